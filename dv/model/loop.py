# Loop predictor

from collections import Counter
from dataclasses import dataclass

from .defs import NUM_SLOTS, CfiKind, chunk_of, make_pc

LOOP_ENTRIES = 32
LOOP_IDX_WIDTH = 5
LOOP_TAG_WIDTH = 16
LOOP_TAG_MASK = (1 << LOOP_TAG_WIDTH) - 1
LOOP_COUNT_MAX = 1023
LOOP_CONF_MAX = 3
LOOP_AGE_MAX = 7
LOOP_AGE_ALLOC = 7


class LoopError(Exception):
    """The calls broke a rule that the loop model relies on."""


def loop_tag(pc):
    """Tag of the branch whose own 38-bit address is pc: pc[15:0] XOR pc[31:16]."""
    return (pc ^ (pc >> LOOP_TAG_WIDTH)) & LOOP_TAG_MASK


def slot_pc(start_pc, offset):
    return make_pc(chunk_of(start_pc), offset)


@dataclass
class LoopEntry:
    valid: bool = False
    tag: int = 0
    direction: bool = False
    trip: int = 0
    count: int = 0
    confidence: int = 0
    age: int = 0


# Lookup result of a block in s1

@dataclass(frozen=True)
class LoopSlot:
    """One slot's lookup, as loop_slot_t plus the slot's offset (not packed).

    taken is the loop prediction of a hit, whether confident or not. Every
    packed field is zero for a slot that missed or did not search.
    """

    hit: bool = False
    idx: int = 0
    confident: bool = False
    taken: bool = False
    offset: int = 0

    def pack(self):
        return (int(self.hit) << (LOOP_IDX_WIDTH + 2)) | (self.idx << 2) | (int(self.confident) << 1) | int(self.taken)


NO_LOOP_SLOT = LoopSlot()


@dataclass(frozen=True)
class LoopMeta:
    """Training meta (loop_meta_t): per slot the override flag and the loop prediction."""

    used: tuple = (False, False)
    taken: tuple = (False, False)

    def pack(self):
        used = sum(int(bool(value)) << slot for slot, value in enumerate(self.used))
        taken = sum(int(bool(value)) << slot for slot, value in enumerate(self.taken))
        return (used << NUM_SLOTS) | taken

    @classmethod
    def unpack(cls, value):
        return cls(
            used=tuple(bool((value >> (NUM_SLOTS + slot)) & 1) for slot in range(NUM_SLOTS)),
            taken=tuple(bool((value >> slot) & 1) for slot in range(NUM_SLOTS)),
        )


@dataclass(frozen=True)
class LoopLookup:
    slots: tuple = (NO_LOOP_SLOT, NO_LOOP_SLOT)

    @property
    def used(self):
        """Per slot: the confident loop prediction replaces TAGE (a loop override)."""
        return tuple(slot.confident for slot in self.slots)

    def directions(self, tage_taken):
        """Per slot the conditional direction: the loop's when confident, else tage_taken[k]."""
        return tuple(slot.taken if slot.confident else bool(tage) for slot, tage in zip(self.slots, tage_taken))

    def meta(self):
        return LoopMeta(self.used, tuple(slot.taken for slot in self.slots))

    def pack(self):
        """loop_s2_t, slot 1 in the most significant bits."""
        width = LOOP_IDX_WIDTH + 3
        return sum(slot.pack() << (width * position) for position, slot in enumerate(self.slots))


@dataclass(frozen=True)
class LoopSnapshot:
    """Checkpoint of one block: the 32 speculative counts before its s2 update,
    and per slot the entry it hit in s1 (None for none) and its offset."""

    counts: tuple
    hits: tuple
    offsets: tuple


def actual_outcomes(snapshot, offset, kind, taken, voided=False):
    """Per slot the outcome that a redirect at offset applies, None where it applies nothing.

    A slot that hit and lies below the redirect offset was not taken. A slot at
    the redirect offset takes the redirect's direction when the redirect kind
    is CfiCond. A voided entry applies nothing.
    """
    outcomes = []
    for hit, slot_offset in zip(snapshot.hits, snapshot.offsets):
        if voided or hit is None:
            outcomes.append(None)
        elif slot_offset < offset:
            outcomes.append(False)
        elif slot_offset == offset and kind == CfiKind.COND:
            outcomes.append(bool(taken))
        else:
            outcomes.append(None)
    return tuple(outcomes)


class LoopPredictor:
    """Loop predictor tables, speculative counts and per-entry checkpoints.

    Within one cycle the calls must come in this order: restore (a redirect
    taken in the cycle before), update (the block in s2), lookup (the block
    in s1), train (the commit in u2). That order gives the s1 bypass of the
    s2 update, keeps a same-cycle u2 write out of the s1 read and the s2
    snapshot, and lets an allocation win over a same-cycle restore or s2
    update of its entry.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        """State after reset and the initialization sweep, with no checkpoint."""
        self.sweep()
        self.checkpoints = {}
        self.events = Counter()

    def sweep(self):
        """Initialization sweep or table flush: every entry and speculative count cleared.

        The checkpoints are kept, because the checkpoint memory is not swept.
        """
        self.entries = [LoopEntry() for _ in range(LOOP_ENTRIES)]
        self.spec_counts = [0] * LOOP_ENTRIES

    # Search by tag

    def find(self, tag):
        """Index of the valid entry holding tag, or None."""
        hits = [idx for idx, entry in enumerate(self.entries) if entry.valid and entry.tag == tag]
        if len(hits) > 1:
            raise LoopError(f"entries {hits} share tag {tag:#06x}")
        return hits[0] if hits else None

    # Prediction

    def lookup(self, start_pc, slots, enabled=True):
        """Stage s1. Search the entries for every valid CfiCond slot of the block.

        slots are the block's BTB slots (defs.Slot). Returns a LoopLookup whose
        directions() gives the final conditional directions from the TAGE ones
        and whose meta() is the block's training meta. A disabled predictor
        misses for every slot.
        """
        result = []
        for slot in slots:
            if not enabled or not slot.valid or slot.kind != CfiKind.COND:
                result.append(LoopSlot(offset=slot.offset if slot.valid else 0))
                continue
            idx = self.find(loop_tag(slot_pc(start_pc, slot.offset)))
            if idx is None:
                result.append(LoopSlot(offset=slot.offset))
                continue
            entry = self.entries[idx]
            exit_now = self.spec_counts[idx] == entry.trip
            result.append(
                LoopSlot(
                    hit=True,
                    idx=idx,
                    confident=entry.confidence == LOOP_CONF_MAX,
                    taken=(not entry.direction) if exit_now else entry.direction,
                    offset=slot.offset,
                )
            )
        return LoopLookup(tuple(result))

    def _step(self, idx, direction):
        """Move a speculative count with one direction, against the entry's direction now."""
        if bool(direction) == self.entries[idx].direction:
            self.spec_counts[idx] = min(self.spec_counts[idx] + 1, LOOP_COUNT_MAX)
        else:
            self.spec_counts[idx] = 0

    def snapshot(self, lookup):
        """The checkpoint that a block with this lookup would take now."""
        return LoopSnapshot(
            counts=tuple(self.spec_counts),
            hits=tuple(slot.idx if slot.hit else None for slot in lookup.slots),
            offsets=tuple(slot.offset for slot in lookup.slots),
        )

    def update(self, idx, lookup, slot_taken):
        """Stage s2 of the block that took queue entry idx.

        Takes the block's snapshot and keeps it under idx, then moves the count
        of the entry that each slot reached hit in s1, with the slot's final
        direction. slot_taken are the final per-slot directions (FinalPred.slot_taken).
        A slot after a taken slot is not reached. Returns the snapshot.
        """
        snapshot = self.snapshot(lookup)
        self.checkpoints[idx] = snapshot

        for slot, taken in zip(lookup.slots, slot_taken):
            if slot.hit:
                self._step(slot.idx, taken)
            if taken:
                break
        return snapshot

    def actual_outcomes(self, idx, offset, kind, taken, voided=False):
        """Outcomes that a redirect of entry idx applies (see actual_outcomes)."""
        return actual_outcomes(self._checkpoint(idx), offset, kind, taken, voided)

    def _checkpoint(self, idx):
        if idx not in self.checkpoints:
            raise LoopError(f"no loop checkpoint for entry {idx}")
        return self.checkpoints[idx]

    def restore(self, idx, outcomes):
        """Redirect of entry idx, applied in the cycle after the redirect is taken.

        Every speculative count returns to the entry's snapshot, then each
        non-None outcome (per slot) moves the count of the entry that slot hit.
        """
        snapshot = self._checkpoint(idx)
        self.spec_counts = list(snapshot.counts)
        for hit, outcome in zip(snapshot.hits, outcomes):
            if hit is not None and outcome is not None:
                self._step(hit, outcome)
        self.events["restore"] += 1

    # Training in u2

    def train(self, start_pc, slots, outcomes, meta, tage_taken):
        """Update stage u2 of a commit. Slot 0 trains before slot 1.

        slots are the entry's BTB slots (Meta.slots), outcomes the per-slot
        direction of each confirmed conditional slot or None (tage.slot_outcomes),
        meta the entry's LoopMeta and tage_taken the per-slot TAGE prediction.
        Returns {"alloc": count, "alloc_fail": count} for the table events.
        """
        events = {"alloc": 0, "alloc_fail": 0}
        for position, slot in enumerate(slots):
            outcome = outcomes[position]
            if outcome is None:
                continue
            self._train_slot(
                loop_tag(slot_pc(start_pc, slot.offset)),
                bool(outcome),
                bool(meta.used[position]),
                bool(meta.taken[position]),
                bool(tage_taken[position]),
                events,
            )
        return events

    def _train_slot(self, tag, outcome, used, loop_taken, tage_taken, events):
        idx = self.find(tag)
        if idx is not None:
            entry = self.entries[idx]

            # Iteration or exit
            if outcome == entry.direction:
                if entry.count == LOOP_COUNT_MAX:
                    entry.valid = False
                    self.events["too_long"] += 1
                else:
                    entry.count += 1
            else:
                if entry.count == entry.trip:
                    entry.confidence = min(entry.confidence + 1, LOOP_CONF_MAX)
                else:
                    entry.trip = entry.count
                    entry.confidence = 0
                    self.events["trip_change"] += 1
                entry.count = 0

            # Override result
            if used and loop_taken != outcome:
                entry.valid = False
                self.events["override_wrong"] += 1
            elif used and tage_taken != outcome:
                entry.age = min(entry.age + 1, LOOP_AGE_MAX)
                self.events["override_saves"] += 1
            return

        if tage_taken == outcome:
            return

        # Allocate the lowest free or aged-out entry
        victim = next(
            (idx for idx, entry in enumerate(self.entries) if not entry.valid or entry.age == 0), None
        )
        if victim is None:
            for entry in self.entries:
                entry.age -= 1
            self.events["alloc_fail"] += 1
            events["alloc_fail"] += 1
            return
        self.entries[victim] = LoopEntry(
            valid=True,
            tag=tag,
            direction=not outcome,
            trip=0,
            count=0,
            confidence=0,
            age=LOOP_AGE_ALLOC,
        )
        self.spec_counts[victim] = 0
        self.events["alloc"] += 1
        events["alloc"] += 1
