# Return address stack

from collections import Counter
from dataclasses import dataclass, field, replace
from enum import IntEnum

from .defs import PC_MASK, CfiKind, chunk_of, make_pc

RAS_DEPTH = 16
RAS_PTR_MASK = RAS_DEPTH - 1


class RasError(Exception):
    """The calls broke a rule that the return stack model relies on."""


class RasOp(IntEnum):
    NONE = 0
    PUSH = 1
    POP = 2
    POP_PUSH = 3


def ras_op(kind):
    """Stack operation of a control-flow kind. Direct and indirect calls push."""
    if kind in (CfiKind.CALL, CfiKind.ICALL):
        return RasOp.PUSH
    if kind == CfiKind.RET:
        return RasOp.POP
    if kind == CfiKind.POP_PUSH:
        return RasOp.POP_PUSH
    return RasOp.NONE


def pops(op):
    return op in (RasOp.POP, RasOp.POP_PUSH)


def pushes(op):
    return op in (RasOp.PUSH, RasOp.POP_PUSH)


def return_address(start_pc, offset, rvc):
    """Address after the instruction at offset in start_pc's chunk."""
    return (make_pc(chunk_of(start_pc), offset) + (1 if rvc else 2)) & PC_MASK


def actual_op(redirect, start_pc):
    """(op, return address) that a redirect applies to its entry."""
    op = ras_op(redirect.kind)
    address = return_address(start_pc, redirect.offset, redirect.rvc) if pushes(op) else 0
    return op, address


def commit_op(taken_cfi, start_pc):
    """(op, return address) of a committed block."""
    if not taken_cfi.valid:
        return RasOp.NONE, 0
    op = ras_op(taken_cfi.kind)
    address = return_address(start_pc, taken_cfi.offset, taken_cfi.rvc) if pushes(op) else 0
    return op, address


def block_op(start_pc, slots, slot_taken):
    """(op, return address) of a final prediction: that of its first taken slot."""
    for slot, taken in zip(slots, slot_taken):
        if slot.valid and taken:
            op = ras_op(slot.kind)
            address = return_address(start_pc, slot.offset, slot.rvc) if pushes(op) else 0
            return op, address
    return RasOp.NONE, 0


def slot_address(start_pc, slots, slot_taken):
    """Address that a block writes into its slot in s2, whatever its op.

    It follows the first taken slot, or slot 0 when none is taken. An empty
    slot counts as a 4-byte instruction at offset 0.
    """
    for slot, taken in zip(slots, slot_taken):
        if slot.valid and taken:
            return return_address(start_pc, slot.offset, slot.rvc)
    first = slots[0]
    if first.valid:
        return return_address(start_pc, first.offset, first.rvc)
    return return_address(start_pc, 0, False)


# Positions and checkpoints

@dataclass(frozen=True)
class Position:
    """A queue index (queued, naming that entry's slot) or a committed stack position.

    Only queued and value take part in comparisons, as in the design. The
    model also notes which write of the index a queued position was taken
    from (generation), and marks a position stale when it was reached
    through a stale one, for the cross-check.
    """

    queued: bool
    value: int
    generation: int = field(default=0, compare=False)
    stale: bool = field(default=False, compare=False)

    @classmethod
    def queue(cls, idx, generation=0):
        return cls(True, idx, generation)

    @classmethod
    def committed(cls, position, stale=False):
        return cls(False, position & RAS_PTR_MASK, stale=stale)

    def __str__(self):
        return f"q{self.value}" if self.queued else f"c{self.value}"


@dataclass(frozen=True)
class RasTop:
    """Speculative top of stack: a position and a count from 0 to 16. Also a block's snapshot."""

    position: Position
    count: int


@dataclass(frozen=True)
class RasSlot:
    address: int
    link: Position


@dataclass(frozen=True)
class RasRead:
    """Top of stack as s1 reads it. address is 0 when not valid.

    stale is set when the top names an entry that committed without a push.
    """

    valid: bool
    address: int
    stale: bool = field(default=False, compare=False)


# Plain list stacks, for cross-checking

class ListRas:
    """Return stack kept as Python lists, with a full copy per queue entry.

    Each list is bottom first, at most 16 long, and drops its oldest entry on
    overflow. It shares no state or rule with Ras beyond the stack operations.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.committed = []
        self.speculative = []
        self.checkpoints = {}

    @staticmethod
    def apply(stack, op, address):
        if pops(op) and stack:
            stack.pop()
        if pushes(op):
            stack.append(address)
            if len(stack) > RAS_DEPTH:
                del stack[0]

    def update(self, idx, op, address):
        self.checkpoints[idx] = tuple(self.speculative)
        self.apply(self.speculative, op, address)

    def restore(self, idx, op, address, voided=False):
        self.speculative = list(self.checkpoints[idx])
        if not voided:
            self.apply(self.speculative, op, address)

    def commit(self, op, address):
        self.apply(self.committed, op, address)

    def read(self):
        if self.speculative:
            return RasRead(True, self.speculative[-1])
        return RasRead(False, 0)


class Ras:
    """Committed stack, speculative top, per-index slots and snapshots.

    Queue entries are live from their update until they commit or a restore
    frees them. The model keeps its own list of live entries in order and
    raises RasError when the calls break that order. Slots and snapshots are
    kept per queue index until the next write to that index, because a
    position can still name an entry after it has committed without a push.
    A ListRas shadow takes the same operations, and cross_check() compares
    the two wherever the list view holds.

    A slot write takes effect at the end of its cycle: it waits in pending
    until settle(), which update(), squash() and restore() call first, since
    each of them starts a new cycle. Reads in the cycle see the slots as
    they were, except the address of a top that the cycle pushed.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        """State after reset: both stacks empty, pointer 0, no live entry."""
        self.stack = [0] * RAS_DEPTH
        self.pointer = 0
        self.committed_count = 0
        self.top = RasTop(Position.committed(0), 0)
        self.slots = {}
        self.pending = {}
        self.pushed = False
        self.checkpoints = {}
        self.generations = Counter()
        self.unpushed = set()
        self.ops = {}
        self.live = []
        self.shadow = ListRas()
        self.events = Counter()

    # Top of stack

    def unpushed_entry(self, position):
        """The position names an entry that committed without a push."""
        return position.queued and (position.value, position.generation) in self.unpushed

    def stale(self, position):
        """The position names an entry that committed without a push, or was reached through one."""
        return position.stale or self.unpushed_entry(position)

    def settle(self):
        """End of a cycle: the slot writes of the cycle take effect."""
        self.slots.update(self.pending)
        self.pending = {}
        self.pushed = False

    def _slot(self, idx, settled):
        """The slot as it was before the writes of the cycle, or as they leave it."""
        slot = self.slots.get(idx) if settled else self.pending.get(idx, self.slots.get(idx))
        if slot is None:
            raise RasError(f"position q{idx} names an entry with no slot")
        return slot

    def address_at(self, position, settled=True):
        if position.queued:
            return self._slot(position.value, settled).address
        return self.stack[position.value]

    def below(self, position, settled=True):
        if position.queued:
            link = self._slot(position.value, settled).link
        else:
            link = Position.committed(position.value - 1)
        if self.stale(position) and not link.stale:
            link = replace(link, stale=True)
        return link

    def read(self):
        """Stage s1. Top of the speculative stack, valid when the count is above 0.

        A return or pop-then-push slot takes the address when valid, and the
        BTB target otherwise.
        """
        if self.top.count == 0:
            return RasRead(False, 0)
        position = self.top.position
        settled = not (self.pushed and position.queued and position.value in self.pending)
        return RasRead(True, self.address_at(position, settled), self.unpushed_entry(position))

    @property
    def count(self):
        return self.top.count

    def chain(self):
        """The count positions reachable from the top, top first, once the cycle's writes are made."""
        positions = []
        position = self.top.position
        for _ in range(self.top.count):
            positions.append(position)
            position = self.below(position, settled=False)
        return positions

    def speculative_stack(self):
        """The count addresses reachable from the top, bottom first, once the cycle's writes are made."""
        return [self.address_at(position, settled=False) for position in self.chain()][::-1]

    def committed_stack(self):
        """The committed stack's count entries, bottom first."""
        return [self.stack[(self.pointer - depth) & RAS_PTR_MASK] for depth in range(self.committed_count)][::-1]

    # Speculative operations

    def _link(self, op):
        """Link that a slot written with op takes: the top, or where a pop-then-push's pop lands."""
        if op == RasOp.POP_PUSH and self.top.count > 0:
            return self.below(self.top.position)
        return self.top.position

    def _write(self, idx, op, address):
        """Slot write of a block in s2, which starts a new generation of the index."""
        self.generations[idx] += 1
        self.pending[idx] = RasSlot(address, self._link(op))

    def _apply(self, idx, op):
        top = self.top
        if pops(op):
            if top.count == 0:
                self.events["underflow"] += 1
            else:
                top = RasTop(self.below(top.position), top.count - 1)
        if pushes(op):
            top = RasTop(Position.queue(idx, self.generations[idx]), min(top.count + 1, RAS_DEPTH))
            self.pushed = True
        self.top = top

    def update(self, idx, start_pc, slots, slot_taken, enabled=True):
        """Stage s2 of the block that took queue entry idx.

        Takes the block's snapshot (the top before the update) and keeps it
        under idx, writes the block's slot, then applies the operation of the
        block's first taken slot: slots are the block's BTB slots (defs.Slot),
        slot_taken its final per-slot directions. A block with the stack
        disabled writes its slot and applies nothing. Returns the op applied.
        """
        self.settle()
        if idx in self.live:
            raise RasError(f"entry {idx} updated while live")
        op, _ = block_op(start_pc, slots, slot_taken) if enabled else (RasOp.NONE, 0)
        address = slot_address(start_pc, slots, slot_taken)
        self.live.append(idx)
        self.checkpoints[idx] = self.top
        self.ops[idx] = op
        self._write(idx, op, address)
        self._apply(idx, op)
        self.shadow.update(idx, op, address)
        return op

    def squash(self, idx, start_pc, slots, slot_taken, enabled=True):
        """Stage s2 of a block that a redirect squashes in the same cycle.

        Only the block's slot is written, as update() writes it. The top is
        left alone, because the restore of the next cycle replaces it.
        """
        self.settle()
        if idx in self.live:
            raise RasError(f"squashed block writes entry {idx}, which is live")
        op, _ = block_op(start_pc, slots, slot_taken) if enabled else (RasOp.NONE, 0)
        self._write(idx, op, slot_address(start_pc, slots, slot_taken))
        self.events["squashed_write"] += 1

    def restore(self, idx, op, address, voided=False):
        """Redirect of live entry idx with its actual op (actual_op of the redirect).

        The top returns to idx's snapshot and, unless the redirect voids the
        entry, the actual op is applied, writing idx's slot when it pushes.
        Every younger entry, and idx itself when voided, stops being live.
        Slots and snapshots stay as they are.
        """
        self.settle()
        if idx not in self.live:
            raise RasError(f"redirect of entry {idx}, which is not live")
        position = self.live.index(idx)
        for entry in self.live[position if voided else position + 1:]:
            self.ops.pop(entry, None)
        self.live = self.live[:position if voided else position + 1]

        self.top = self.checkpoints[idx]
        if not voided:
            self.ops[idx] = op
            if pushes(op):
                self.pending[idx] = RasSlot(address, self._link(op))
            self._apply(idx, op)
        self.shadow.restore(idx, op, address, voided)
        self.events["restore"] += 1

    # Commit in u2

    def commit(self, idx, start_pc, taken_cfi, enabled=True):
        """Update stage u2 of the commit of entry idx, the oldest live entry.

        Applies the committed op to the committed stack, unless the entry had
        the stack disabled. A push then turns every queue-index position
        naming idx (the top, slot links, snapshots) into the committed
        position of the new pointer, where it landed. A commit without a
        push changes no position. Returns the op.
        """
        if not self.live or self.live[0] != idx:
            raise RasError(f"commit of entry {idx}, which is not the oldest live entry")
        op, address = commit_op(taken_cfi, start_pc) if enabled else (RasOp.NONE, 0)

        # Committed stack
        if pops(op):
            if self.committed_count == 0:
                self.events["commit_underflow"] += 1
            else:
                self.pointer = (self.pointer - 1) & RAS_PTR_MASK
                self.committed_count -= 1
        if pushes(op):
            self.pointer = (self.pointer + 1) & RAS_PTR_MASK
            self.stack[self.pointer] = address
            self.committed_count = min(self.committed_count + 1, RAS_DEPTH)

        # Positions naming the entry
        if pushes(op):
            named = Position.queue(idx)

            def convert(position):
                if position != named:
                    return position
                return Position.committed(self.pointer, self.stale(position))

            self.top = RasTop(convert(self.top.position), self.top.count)
            self.slots = {entry: RasSlot(slot.address, convert(slot.link)) for entry, slot in self.slots.items()}
            self.pending = {entry: RasSlot(slot.address, convert(slot.link)) for entry, slot in self.pending.items()}
            self.checkpoints = {
                entry: RasTop(convert(snapshot.position), snapshot.count)
                for entry, snapshot in self.checkpoints.items()
            }
        else:
            self.unpushed.add((idx, self.generations[idx]))
        self.ops.pop(idx, None)
        self.live.pop(0)
        self.shadow.commit(op, address)
        return op

    # Cross-check against the list stacks

    def cross_check(self):
        """Raise RasError when a stack differs from the shadow's list.

        The speculative stack is compared only while no position on it names
        an entry that committed without a push. Such a position reads its
        slot as the last write left it, which no list holds, so the check
        counts a stale_position event instead.
        """
        if any(self.stale(position) for position in self.chain()):
            self.events["stale_position"] += 1
        else:
            speculative = self.speculative_stack()
            if speculative != self.shadow.speculative:
                raise RasError(
                    f"speculative stack {fmt(speculative)} differs from list {fmt(self.shadow.speculative)}"
                )
        committed = self.committed_stack()
        if committed != self.shadow.committed:
            raise RasError(f"committed stack {fmt(committed)} differs from list {fmt(self.shadow.committed)}")


def fmt(addresses):
    return "[" + ", ".join(f"{address:#x}" for address in addresses) + "]"
