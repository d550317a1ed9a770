"""List-stack model of the return address stack along the predicted path."""

RAS_DEPTH = 16

# ras_op_e
OP_NONE = 0
OP_PUSH = 1
OP_POP = 2
OP_POP_PUSH = 3


def pops(op):
    return op in (OP_POP, OP_POP_PUSH)


def pushes(op):
    return op in (OP_PUSH, OP_POP_PUSH)


def apply_op(stack, op, addr):
    """A pop of an empty stack changes nothing, and a push onto a full one
    drops the oldest address."""
    if pops(op) and stack:
        stack.pop()
    if pushes(op):
        stack.append(addr)
        if len(stack) > RAS_DEPTH:
            del stack[0]


class StackModel:
    """Speculative stack with a copy per queue entry taken before the entry's
    own operation, and the committed stack."""

    def __init__(self):
        self.spec = []
        self.snapshots = {}
        self.committed = []

    def predict(self, idx, op, addr):
        """s2 of entry idx. Returns whether the block pops an empty stack."""
        self.snapshots[idx] = list(self.spec)
        underflow = pops(op) and not self.spec
        apply_op(self.spec, op, addr)
        return underflow

    def restore(self, idx, op, addr):
        """Redirect of entry idx: its snapshot, then its actual operation."""
        self.spec = list(self.snapshots[idx])
        apply_op(self.spec, op, addr)

    def commit(self, op, addr):
        apply_op(self.committed, op, addr)

    def top(self):
        """(count, address at the top or 0 when empty)"""
        return len(self.spec), (self.spec[-1] if self.spec else 0)
