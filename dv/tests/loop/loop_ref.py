"""Loop predictor reference: the specification's rules applied one event at a time."""

from dataclasses import dataclass

ENTRIES = 32
COUNT_MAX = 1023
CONF_MAX = 3
AGE_MAX = 7
KIND_COND = 1


def loop_tag(pc):
    """Tag of the branch at PC bits 38..1: the low 16 bits XOR the next 16."""
    return (pc & 0xFFFF) ^ ((pc >> 16) & 0xFFFF)


def branch_pc(start_pc, offset):
    return (start_pc & ~0xF) | offset


@dataclass
class Entry:
    valid: bool = False
    tag: int = 0
    direction: bool = False
    trip: int = 0
    committed: int = 0
    spec: int = 0
    conf: int = 0
    age: int = 0


@dataclass(frozen=True)
class SlotPrediction:
    hit: bool = False
    idx: int = 0
    confident: bool = False
    taken: bool = False


@dataclass(frozen=True)
class CheckpointSlot:
    hit: bool
    idx: int
    offset: int


@dataclass(frozen=True)
class Checkpoint:
    counts: tuple
    slots: tuple


@dataclass(frozen=True)
class TrainSlot:
    """A confirmed conditional slot of a commit."""

    tag: int
    outcome: bool
    used: bool
    loop_taken: bool
    tage_taken: bool


class LoopPredictor:
    def __init__(self):
        self.entries = [Entry() for _ in range(ENTRIES)]

    def sweep(self):
        self.entries = [Entry() for _ in range(ENTRIES)]

    def find(self, tag):
        for idx, entry in enumerate(self.entries):
            if entry.valid and entry.tag == tag:
                return idx
        return None

    # Prediction

    def lookup(self, start_pc, slots):
        """slots: (valid, offset, kind) per slot. Only valid conditional slots search."""
        result = []
        for valid, offset, kind in slots:
            if not (valid and kind == KIND_COND):
                result.append(SlotPrediction())
                continue
            idx = self.find(loop_tag(branch_pc(start_pc, offset)))
            if idx is None:
                result.append(SlotPrediction())
                continue
            entry = self.entries[idx]
            exit_now = entry.spec == entry.trip
            taken = (not entry.direction) if exit_now else entry.direction
            result.append(SlotPrediction(True, idx, entry.conf == CONF_MAX, taken))
        return result

    def _advance(self, idx, direction):
        entry = self.entries[idx]
        if direction == entry.direction:
            entry.spec = min(entry.spec + 1, COUNT_MAX)
        else:
            entry.spec = 0

    def snapshot(self, predictions, offsets):
        counts = tuple(entry.spec for entry in self.entries)
        slots = tuple(
            CheckpointSlot(pred.hit, pred.idx, offset) for pred, offset in zip(predictions, offsets)
        )
        return Checkpoint(counts, slots)

    def predict_update(self, predictions, update, taken):
        """Final directions of the block in s2, slot 0 first."""
        for slot, pred in enumerate(predictions):
            if pred.hit and update[slot]:
                self._advance(pred.idx, taken[slot])

    # Recovery

    def restore(self, checkpoint, offset, cond, taken, voided):
        for idx, count in enumerate(checkpoint.counts):
            self.entries[idx].spec = count
        if voided:
            return
        for slot in checkpoint.slots:
            if not slot.hit:
                continue
            if slot.offset < offset:
                self._advance(slot.idx, False)
            elif slot.offset == offset and cond:
                self._advance(slot.idx, taken)

    # Training

    def train(self, slots):
        """Confirmed conditional slots of one commit, slot 0 first. Returns the allocated entries."""
        allocated = []
        for slot in slots:
            idx = self._train_slot(slot)
            if idx is not None:
                allocated.append(idx)
        return allocated

    def _train_slot(self, slot):
        idx = self.find(slot.tag)
        if idx is not None:
            entry = self.entries[idx]
            if slot.outcome == entry.direction:
                if entry.committed == COUNT_MAX:
                    entry.valid = False
                else:
                    entry.committed += 1
            else:
                if entry.committed == entry.trip:
                    entry.conf = min(entry.conf + 1, CONF_MAX)
                else:
                    entry.trip = entry.committed
                    entry.conf = 0
                entry.committed = 0
            if slot.used and slot.loop_taken != slot.outcome:
                entry.valid = False
            elif slot.used and slot.tage_taken != slot.outcome:
                entry.age = min(entry.age + 1, AGE_MAX)
            return None

        if slot.tage_taken == slot.outcome:
            return None
        for idx, entry in enumerate(self.entries):
            if not entry.valid or entry.age == 0:
                self.entries[idx] = Entry(
                    valid=True,
                    tag=slot.tag,
                    direction=not slot.outcome,
                    trip=0,
                    committed=0,
                    spec=0,
                    conf=0,
                    age=AGE_MAX,
                )
                return idx
        for entry in self.entries:
            entry.age -= 1
        return None
