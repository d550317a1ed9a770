# Return address stack

from collections import Counter
from dataclasses import dataclass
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


# Positions and checkpoints

@dataclass(frozen=True)
class Position:
    """A queue index (queued, naming that entry's slot) or a committed stack position."""

    queued: bool
    value: int

    @classmethod
    def queue(cls, idx):
        return cls(True, idx)

    @classmethod
    def committed(cls, position):
        return cls(False, position & RAS_PTR_MASK)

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
    """Top of stack as s1 reads it. address is 0 when not valid."""

    valid: bool
    address: int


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
    """Committed stack, speculative top, per-entry slots and snapshots.

    Queue entries are live from their update until they commit or a restore
    frees them. The model keeps its own list of live entries in order and
    raises RasError when the calls break that order, or when a commit
    applies another operation than the one its entry applied last. Only an
    entry whose last operation pushed holds a slot, so a position that
    names any other entry raises RasError when it is read. A ListRas shadow
    takes the same operations, and cross_check() compares the two.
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
        self.checkpoints = {}
        self.ops = {}
        self.live = []
        self.shadow = ListRas()
        self.events = Counter()

    # Top of stack

    def address_at(self, position):
        if position.queued:
            if position.value not in self.slots:
                raise RasError(f"position {position} names an entry with no slot")
            return self.slots[position.value].address
        return self.stack[position.value]

    def below(self, position):
        if position.queued:
            if position.value not in self.slots:
                raise RasError(f"position {position} names an entry with no slot")
            return self.slots[position.value].link
        return Position.committed(position.value - 1)

    def read(self):
        """Stage s1. Top of the speculative stack, valid when the count is above 0.

        A return or pop-then-push slot takes the address when valid, and the
        BTB target otherwise.
        """
        if self.top.count == 0:
            return RasRead(False, 0)
        return RasRead(True, self.address_at(self.top.position))

    @property
    def count(self):
        return self.top.count

    def speculative_stack(self):
        """The count addresses reachable from the top, bottom first."""
        addresses = []
        position = self.top.position
        for _ in range(self.top.count):
            addresses.append(self.address_at(position))
            position = self.below(position)
        return addresses[::-1]

    def committed_stack(self):
        """The committed stack's count entries, bottom first."""
        return [self.stack[(self.pointer - depth) & RAS_PTR_MASK] for depth in range(self.committed_count)][::-1]

    # Speculative operations

    def _apply(self, idx, op, address):
        top = self.top
        if pops(op):
            if top.count == 0:
                self.events["underflow"] += 1
            else:
                top = RasTop(self.below(top.position), top.count - 1)
        if pushes(op):
            self.slots[idx] = RasSlot(address, top.position)
            top = RasTop(Position.queue(idx), min(top.count + 1, RAS_DEPTH))
        self.ops[idx] = op
        self.top = top

    def update(self, idx, start_pc, slots, slot_taken, enabled=True):
        """Stage s2 of the block that took queue entry idx.

        Takes the block's snapshot (the top before the update) and keeps it
        under idx, then applies the operation of the block's first taken slot:
        slots are the block's BTB slots (defs.Slot), slot_taken its final
        per-slot directions. A block with the stack disabled applies nothing.
        Returns the op applied.
        """
        if idx in self.live:
            raise RasError(f"entry {idx} updated while live")
        op, address = block_op(start_pc, slots, slot_taken) if enabled else (RasOp.NONE, 0)
        self.live.append(idx)
        self.checkpoints[idx] = self.top
        self.slots.pop(idx, None)
        self._apply(idx, op, address)
        self.shadow.update(idx, op, address)
        return op

    def restore(self, idx, op, address, voided=False):
        """Redirect of live entry idx with its actual op (actual_op of the redirect).

        The top returns to idx's snapshot and, unless the redirect voids the
        entry, the actual op is applied with idx's slot. Every younger entry,
        and idx itself when voided, stops being live.
        """
        if idx not in self.live:
            raise RasError(f"redirect of entry {idx}, which is not live")
        position = self.live.index(idx)
        freed = self.live[position if voided else position + 1:]
        self.live = self.live[:position if voided else position + 1]
        for entry in freed:
            self.slots.pop(entry, None)
            self.ops.pop(entry, None)
            if entry != idx:
                self.checkpoints.pop(entry, None)

        # The snapshot predates idx's own push, so nothing names its old slot
        self.top = self.checkpoints[idx]
        self.slots.pop(idx, None)
        if voided:
            self.checkpoints.pop(idx)
        else:
            self._apply(idx, op, address)
        self.shadow.restore(idx, op, address, voided)
        self.events["restore"] += 1

    # Commit in u2

    def last_applied(self, idx):
        """(op, return address) that live entry idx applied last, in s2 or at its last redirect."""
        op = self.ops[idx]
        return op, self.slots[idx].address if pushes(op) else 0

    def commit(self, idx, start_pc, taken_cfi, enabled=True):
        """Update stage u2 of the commit of entry idx, the oldest live entry.

        Applies the committed op to the committed stack, unless the entry had
        the stack disabled. A push then turns every queue-index position
        naming idx (the top, slot links, snapshots) into the committed
        position of the new pointer, where it landed. Returns the op.
        """
        if not self.live or self.live[0] != idx:
            raise RasError(f"commit of entry {idx}, which is not the oldest live entry")
        op, address = commit_op(taken_cfi, start_pc) if enabled else (RasOp.NONE, 0)

        # A disagreeing commit would leave positions naming a freed entry
        applied, applied_address = self.last_applied(idx)
        if (op, address) != (applied, applied_address):
            raise RasError(
                f"commit of entry {idx} applies {op.name} {address:#x}, "
                f"but the entry applied {applied.name} {applied_address:#x} last"
            )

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
            landed = Position.committed(self.pointer)

            def convert(position):
                return landed if position == named else position

            self.top = RasTop(convert(self.top.position), self.top.count)
            self.slots = {entry: RasSlot(slot.address, convert(slot.link)) for entry, slot in self.slots.items()}
            self.checkpoints = {
                entry: RasTop(convert(snapshot.position), snapshot.count)
                for entry, snapshot in self.checkpoints.items()
            }
        self.slots.pop(idx, None)
        self.checkpoints.pop(idx, None)
        self.ops.pop(idx, None)
        self.live.pop(0)
        self.shadow.commit(op, address)
        return op

    # Cross-check against the list stacks

    def cross_check(self):
        """Raise RasError when a stack differs from the shadow's list."""
        speculative = self.speculative_stack()
        if speculative != self.shadow.speculative:
            raise RasError(f"speculative stack {fmt(speculative)} differs from list {fmt(self.shadow.speculative)}")
        committed = self.committed_stack()
        if committed != self.shadow.committed:
            raise RasError(f"committed stack {fmt(committed)} differs from list {fmt(self.shadow.committed)}")


def fmt(addresses):
    return "[" + ", ".join(f"{address:#x}" for address in addresses) + "]"
