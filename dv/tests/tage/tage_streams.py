"""Block streams for the TAGE unit bench."""

from dataclasses import dataclass, field

from model.defs import LAST_OFFSET, PC_MASK, CfiKind, Slot

EMPTY = Slot()

# Start PCs live in a few code regions, as halfword addresses
REGIONS = (0x80000000 >> 1, 0x80400000 >> 1, 0x9C000000 >> 1, 0x2_4000_0000 >> 1)


@dataclass
class BlockSpec:
    """One block as the stream chooses it at s0."""

    pc: int
    slots: tuple = (EMPTY, EMPTY)
    rules: tuple = (None, None)
    bim_taken: tuple | None = None
    extra_cond: int = 0
    cut_end: int | None = None
    label: str = ""
    state: dict = field(default_factory=dict)


def random_slots(rng, start_offset, cond_share=0.85):
    """Up to two slots at or after the start offset, in offset order."""
    room = LAST_OFFSET - start_offset
    count = rng.choice((1, 2, 2, 2)) if room >= 1 else 1
    offsets = sorted(rng.sample(range(start_offset, LAST_OFFSET + 1), min(count, room + 1)))
    slots = []
    for position, offset in enumerate(offsets):
        if rng.random() < cond_share or position == 0 and count == 2:
            kind = CfiKind.COND
        else:
            kind = rng.choice((CfiKind.JUMP, CfiKind.CALL, CfiKind.RET, CfiKind.IJUMP))
        target = rng.getrandbits(38)
        slots.append(Slot(True, offset, kind, rng.random() < 0.4, target, rng.randrange(4)))
    while len(slots) < 2:
        slots.append(EMPTY)
    return tuple(slots)


def random_pc(rng, chunks=2048):
    region = rng.choice(REGIONS)
    return (region + 16 * rng.randrange(chunks) + rng.choice((0, 0, 0, rng.randrange(16)))) & PC_MASK


# Direction rules, each evaluated against the history before the block

class Rule:
    def direction(self, history, pred_taken):
        raise NotImplementedError


class Bias(Rule):
    def __init__(self, rng, probability):
        self.rng = rng
        self.probability = probability

    def direction(self, history, pred_taken):
        return self.rng.random() < self.probability


class Period(Rule):
    def __init__(self, pattern):
        self.pattern = pattern
        self.count = 0

    def direction(self, history, pred_taken):
        value = self.pattern[self.count % len(self.pattern)] == "T"
        self.count += 1
        return value


class Loop(Rule):
    def __init__(self, trips):
        self.trips = trips
        self.count = 0

    def direction(self, history, pred_taken):
        self.count += 1
        if self.count == self.trips:
            self.count = 0
            return False
        return True


class Correlated(Rule):
    """XOR of history bits at fixed positions, with a little noise."""

    def __init__(self, rng, positions, invert=False, noise=0.0):
        self.rng = rng
        self.positions = positions
        self.invert = invert
        self.noise = noise

    def direction(self, history, pred_taken):
        value = self.invert
        for position in self.positions:
            value ^= bool(history.bit(position))
        if self.noise and self.rng.random() < self.noise:
            value = not value
        return value


class Fixed(Rule):
    def __init__(self, value):
        self.value = value

    def direction(self, history, pred_taken):
        return self.value


class Adversary(Rule):
    """The opposite of the TAGE prediction, while enabled."""

    def __init__(self, fallback):
        self.fallback = fallback
        self.enabled = False

    def direction(self, history, pred_taken):
        if self.enabled:
            return not pred_taken
        return self.fallback.direction(history, pred_taken)


def random_rule(rng):
    choice = rng.random()
    if choice < 0.2:
        return Bias(rng, rng.choice((0.02, 0.1, 0.9, 0.97)))
    if choice < 0.35:
        return Bias(rng, rng.choice((0.3, 0.5, 0.7)))
    if choice < 0.55:
        length = rng.randint(2, 12)
        return Period("".join(rng.choice("TN") for _ in range(length)))
    if choice < 0.65:
        return Loop(rng.randint(2, 20))
    count = rng.choice((1, 2, 2, 3))
    reach = rng.choice((4, 11, 30, 84, 232, 600))
    positions = sorted(rng.sample(range(reach), count))
    return Correlated(rng, positions, rng.random() < 0.5, rng.choice((0.0, 0.0, 0.02)))


# Streams

class Stream:
    """Chooses the next block and may set the history it is predicted with."""

    wrong_path = 0.0

    def next_block(self, history):
        raise NotImplementedError

    def taken_successor(self, spec, slot):
        """Called when the block ended taken at slot, or with None when it fell through."""


class ProgramStream(Stream):
    """A control-flow graph of static blocks walked by their outcomes."""

    def __init__(self, rng, size=96, wrong_path=0.3):
        self.rng = rng
        self.wrong_path = wrong_path
        self.blocks = []
        for number in range(size):
            pc = random_pc(rng)
            slots = random_slots(rng, pc & 0xF)
            rules = tuple(random_rule(rng) if slot.valid and slot.kind == CfiKind.COND else None for slot in slots)
            successors = tuple(rng.randrange(size) for _ in slots)
            extra = 0
            if rng.random() < 0.15:
                extra = 1 << rng.randrange(pc & 0xF, LAST_OFFSET + 1)
            self.blocks.append((pc, slots, rules, successors, extra))
        self.current = 0

    def next_block(self, history):
        pc, slots, rules, successors, extra = self.blocks[self.current]
        cut_end = None
        if slots[1].valid and self.rng.random() < 0.03:
            cut_end = self.rng.randrange(pc & 0xF, slots[1].offset)
        spec = BlockSpec(pc, slots, rules, extra_cond=extra, cut_end=cut_end, label=f"b{self.current}")
        spec.state["index"] = self.current
        return spec

    def taken_successor(self, spec, slot):
        index = spec.state["index"]
        if slot is None:
            self.current = (index + 1) % len(self.blocks)
        else:
            self.current = self.blocks[index][3][slot]

    def wrong_block(self):
        index = self.rng.randrange(len(self.blocks))
        pc, slots, rules, _, _ = self.blocks[index]
        return BlockSpec(pc, slots, (None, None), label=f"w{index}")


class TripleStream(Stream):
    """Groups of three branches, the third a function of the first two, spread by filler blocks."""

    OPERATORS = {
        "xor": lambda first, second: first ^ second,
        "and": lambda first, second: first and second,
        "or": lambda first, second: first or second,
        "first": lambda first, second: first,
    }

    def __init__(self, rng, groups=10, wrong_path=0.2):
        self.rng = rng
        self.wrong_path = wrong_path
        self.groups = []
        for number in range(groups):
            gap = rng.choice((0, 1, 3, 8, 12))
            operator = rng.choice(tuple(self.OPERATORS))
            pcs = [random_pc(rng) for _ in range(3)]
            fillers = [random_pc(rng) for _ in range(min(gap, 6))]
            self.groups.append((pcs, gap, operator, fillers))
        self.sequence = []
        self.outcomes = {}

    def _expand(self):
        pcs, gap, operator, fillers = self.groups[self.rng.randrange(len(self.groups))]
        steps = [("first", pcs[0])]
        steps += [("filler", fillers[i % len(fillers)]) for i in range(gap)] if fillers else []
        steps.append(("second", pcs[1]))
        steps += [("filler", fillers[i % len(fillers)]) for i in range(gap)] if fillers else []
        steps.append(("third", pcs[2], operator))
        self.sequence.extend(steps)

    def next_block(self, history):
        if not self.sequence:
            self._expand()
        step = self.sequence.pop(0)
        role, pc = step[0], step[1]
        offset = pc & 0xF
        slot = Slot(True, offset, CfiKind.COND, False, self.rng.getrandbits(38), 0)
        spec = BlockSpec(pc, (slot, EMPTY), label=role)
        if role == "first" or role == "second":
            spec.rules = (_Recorder(self, role, Bias(self.rng, 0.5)), None)
        elif role == "filler":
            spec.rules = (Bias(self.rng, 1.0), None)
        else:
            spec.rules = (_Combiner(self, self.OPERATORS[step[2]]), None)
        return spec

    def wrong_block(self):
        pcs, _, _, _ = self.groups[self.rng.randrange(len(self.groups))]
        pc = self.rng.choice(pcs)
        slot = Slot(True, pc & 0xF, CfiKind.COND, False, 0, 0)
        return BlockSpec(pc, (slot, EMPTY), label="wrong")


class _Recorder(Rule):
    def __init__(self, stream, role, rule):
        self.stream = stream
        self.role = role
        self.rule = rule

    def direction(self, history, pred_taken):
        value = self.rule.direction(history, pred_taken)
        self.stream.outcomes[self.role] = value
        return value


class _Combiner(Rule):
    def __init__(self, stream, operator):
        self.stream = stream
        self.operator = operator

    def direction(self, history, pred_taken):
        return bool(self.operator(self.stream.outcomes.get("first", False), self.stream.outcomes.get("second", False)))


class PeriodicStream(Stream):
    """Every block adds exactly one history bit, following a repeating pattern."""

    def __init__(self, rng, pattern="TTN", pcs=7, bim_wrong=True):
        self.rng = rng
        self.pattern = pattern
        self.bim_wrong = bim_wrong
        self.pcs = [random_pc(rng) for _ in range(pcs)]
        self.count = 0
        self.blocks = 0

    def next_block(self, history):
        pc = self.pcs[self.blocks % len(self.pcs)]
        self.blocks += 1
        offset = pc & 0xF
        slot0 = Slot(True, offset, CfiKind.COND, False, self.rng.getrandbits(38), 1)
        slot1 = EMPTY
        if offset < LAST_OFFSET and self.blocks % 2:
            slot1 = Slot(True, self.rng.randrange(offset + 1, LAST_OFFSET + 1), CfiKind.JUMP, False, 0, 2)
        spec = BlockSpec(pc, (slot0, slot1), (Period(self.pattern[self.count % len(self.pattern)]), None))
        # A wrong base prediction keeps new entries failing over to longer tables
        spec.state["bim_wrong"] = self.bim_wrong
        self.count += 1
        return spec


@dataclass
class Context:
    pc: int
    history: int
    slots: tuple
    rules: tuple


class ContextStream(Stream):
    """Blocks predicted from a fixed set of (PC, history) points, as after repeated redirects.

    Alias makes every PC hash to the same row in every table, so the contexts fight over one
    entry per slot and table.
    """

    def __init__(self, rng, count=8, histories=2, alias=False, order="random", rule_maker=None, bim="model"):
        self.rng = rng
        self.order = order
        self.bim = bim
        self.contexts = []
        row_bits = rng.getrandbits(9)
        history_pool = [rng.getrandbits(700) for _ in range(histories)]
        for number in range(count):
            if alias:
                # PC[8:0] ^ PC[17:9] is fixed; the tag bits PC[30:18] differ
                high = rng.getrandbits(9)
                pc = (rng.getrandbits(7) << 31) | (number + 1) << 18 | (high << 9) | (high ^ row_bits)
            else:
                pc = random_pc(rng)
            offset = pc & 0xF
            if offset < LAST_OFFSET and rng.random() < 0.6:
                second = rng.randrange(offset + 1, LAST_OFFSET + 1)
                slots = (
                    Slot(True, offset, CfiKind.COND, False, rng.getrandbits(38), 0),
                    Slot(True, second, CfiKind.COND, True, rng.getrandbits(38), 1),
                )
            else:
                slots = (Slot(True, offset, CfiKind.COND, False, rng.getrandbits(38), 0), EMPTY)
            maker = rule_maker or (lambda: Bias(rng, rng.choice((0.1, 0.5, 0.9))))
            rules = tuple(maker() if slot.valid else None for slot in slots)
            for history in history_pool:
                self.contexts.append(Context(pc, history, slots, rules))
        self.position = 0

    def next_block(self, history):
        if self.order == "cycle":
            context = self.contexts[self.position % len(self.contexts)]
            self.position += 1
        else:
            context = self.rng.choice(self.contexts)
        history.restore(context.history)
        spec = BlockSpec(context.pc, context.slots, context.rules)
        if self.bim == "wrong":
            spec.state["bim_wrong"] = True
        return spec

    def rules(self):
        seen = []
        for context in self.contexts:
            for rule in context.rules:
                if rule is not None and rule not in seen:
                    seen.append(rule)
        return seen


class SecondSlotStream(Stream):
    """Aliasing two-slot blocks whose first branch falls through as the base predicts and whose
    second branch the base always gets wrong, so that only the second slot allocates and fails.

    Every PC hashes to the same row in every table, as in ContextStream, and each context keeps
    one fixed direction for its second branch.
    """

    def __init__(self, rng, count=10):
        self.rng = rng
        self.history = rng.getrandbits(700)
        row_bits = rng.getrandbits(9)
        self.contexts = []
        for number in range(count):
            # PC[8:0] ^ PC[17:9] is fixed, PC[3:0] leaves room for two slots, PC[30:18] differ
            start = rng.randrange(LAST_OFFSET - 1)
            high = (rng.getrandbits(5) << 4) | ((row_bits ^ start) & 0xF)
            pc = (rng.getrandbits(7) << 31) | (number + 1) << 18 | (high << 9) | (high ^ row_bits)
            first = rng.randrange(start, LAST_OFFSET)
            second = rng.randrange(first + 1, LAST_OFFSET + 1)
            slots = (
                Slot(True, first, CfiKind.COND, False, rng.getrandbits(38), 0),
                Slot(True, second, CfiKind.COND, True, rng.getrandbits(38), 1),
            )
            self.contexts.append((pc, slots, number % 2 == 0))

    def next_block(self, history):
        pc, slots, second_taken = self.rng.choice(self.contexts)
        history.restore(self.history)
        rules = (Fixed(False), Fixed(second_taken))
        return BlockSpec(pc, slots, rules, bim_taken=(False, not second_taken), label="second slot")


class ScriptStream(Stream):
    """A fixed list of blocks, each followed by quiet cycles so that its commit lands first.

    A step is (pc, slots, directions, bimodal directions), or None for a quiet cycle.
    """

    def __init__(self, steps, gap=12):
        self.steps = []
        for step in steps:
            self.steps.append(step)
            self.steps.extend([None] * gap)
        self.position = 0

    def next_block(self, history):
        if self.position >= len(self.steps):
            return None
        step = self.steps[self.position]
        self.position += 1
        if step is None:
            return None
        pc, slots, directions, bim_taken = step
        history.restore(0)
        rules = tuple(Fixed(value) if value is not None else None for value in directions)
        return BlockSpec(pc, slots, rules, bim_taken=bim_taken, label=f"step{self.position}")

    def done(self):
        return self.position >= len(self.steps)
