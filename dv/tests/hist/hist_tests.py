"""History manager tests against a direct fold of a bit-list history."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_PERIOD_NS = 2

# Table history lengths and tag widths, T1 to T6
TABLES = [(4, 8), (11, 9), (30, 10), (84, 11), (232, 12), (640, 13)]
IDX_WIDTH = 9
TAG_MAX = 13
GHR_LEN = 1024
HIST_KEEP = 1024
FTQ_DEPTH = 64
LIVE_LIMIT = 62

CFI_NONE = 0
CFI_COND = 1
OTHER_KINDS = [0, 2, 3, 4, 5, 6]

# Packed widths, first field in the most significant bits
FOLD_WIDTH = IDX_WIDTH + TAG_MAX + (TAG_MAX - 1)
FOLDS_WIDTH = FOLD_WIDTH * len(TABLES)
OUTGOING_WIDTH = 6 * len(TABLES)


def fold(hist, length, width):
    """XOR of h_j * 2^(j mod width) over the newest length bits."""
    bits = hist & ((1 << length) - 1)
    mask = (1 << width) - 1
    result = 0
    while bits:
        result ^= bits & mask
        bits >>= width
    return result


def expected_folds(hist):
    folds = []
    for length, tag_width in TABLES:
        folds.append(
            (fold(hist, length, IDX_WIDTH), fold(hist, length, tag_width), fold(hist, length, tag_width - 1))
        )
    return folds


def unpack_snap(value):
    head = value >> (FOLDS_WIDTH + OUTGOING_WIDTH)
    folds_bits = (value >> OUTGOING_WIDTH) & ((1 << FOLDS_WIDTH) - 1)
    folds = []
    for table in range(len(TABLES)):
        word = (folds_bits >> (FOLD_WIDTH * table)) & ((1 << FOLD_WIDTH) - 1)
        idx = word >> (TAG_MAX + TAG_MAX - 1)
        tag = (word >> (TAG_MAX - 1)) & ((1 << TAG_MAX) - 1)
        tag_short = word & ((1 << (TAG_MAX - 1)) - 1)
        folds.append((idx, tag, tag_short))
    return head, folds


def pack_bits(bits):
    """hist_bits_t: count, then the bits with the first shifted in bit 0."""
    value = len(bits) << 2
    for position, bit in enumerate(bits):
        value |= bit << position
    return value


def pack_layout(slots):
    """slot_layout_t from a list of (offset, cond) in slot order."""
    valid = 0
    offsets = 0
    cond = 0
    for slot, (offset, is_cond) in enumerate(slots):
        valid |= 1 << slot
        offsets |= offset << (4 * slot)
        cond |= int(is_cond) << slot
    return (valid << 10) | (offsets << 2) | cond


def pack_restore(idx, offset, kind, taken, voided, rvc=0, pc=0):
    """restore_t: valid, idx, offset, kind, taken, rvc, voided, pc (38 bits)."""
    return ((1 << 54) | (idx << 48) | (offset << 44) | (kind << 41) | (taken << 40) | (rvc << 39)
            | (voided << 38) | pc)


def actual_bits(slots, offset, kind, taken, voided):
    """Bits of a redirected block: zeros for the conditional slots below the
    offset, then the direction when a conditional branch sits in a slot."""
    if voided:
        return []
    bits = [0 for slot_offset, is_cond in slots if is_cond and slot_offset < offset]
    if kind == CFI_COND and any(slot_offset == offset for slot_offset, _ in slots):
        bits.append(taken)
    return bits


class Block:
    def __init__(self, idx, snap, hist, head, bits, slots):
        self.idx = idx
        self.snap = snap
        self.hist = hist
        self.head = head
        self.bits = bits
        self.slots = slots
        self.s3_cycle = None


class Bench:
    """Plays the prediction pipeline and the queue around the history manager."""

    def __init__(self, dut, seed_salt):
        self.dut = dut
        self.rng = random.Random(cocotb.RANDOM_SEED + seed_salt)
        self.cycle_count = 0
        self.checks = 0
        self.stats = {
            "bits": 0,
            "fire": 0,
            "override": 0,
            "redirect": 0,
            "voided": 0,
            "restore_four": 0,
            "restore_four_then_two": 0,
        }
        self.clear_model()

    def clear_model(self):
        self.hist = 0
        self.head = 0
        self.live = []
        self.next_idx = 0
        self.s1 = None
        self.s2 = None
        self.s3 = None
        self.restore_last_cycle = False
        self.pending_restore_count = 0
        self.last_was_four = False

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start())
        self.idle()
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        self.idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.clear_model()
        await FallingEdge(self.dut.clk_i)

    def idle(self):
        self.dut.pred_hist_s0_fire_i.value = 0
        self.dut.pred_hist_s0_bits_i.value = 0
        self.dut.pred_hist_s2_override_i.value = 0
        self.dut.pred_hist_s2_snap_i.value = 0
        self.dut.pred_hist_s2_bits_i.value = 0
        self.dut.pred_hist_s3_valid_i.value = 0
        self.dut.pred_hist_s3_idx_i.value = 0
        self.dut.pred_hist_s3_snap_i.value = 0
        self.dut.pred_hist_s3_layout_i.value = 0
        self.dut.ftq_hist_restore_i.value = 0

    def shift(self, bits):
        for bit in bits:
            self.hist = ((self.hist << 1) | bit) & ((1 << HIST_KEEP) - 1)
            self.head = (self.head - 1) % GHR_LEN

    def check(self):
        seen = self.dut.hist_pred_s0_snap_o.value
        assert seen.is_resolvable, f"cycle {self.cycle_count}: snapshot unresolved"
        head, folds = unpack_snap(seen.to_unsigned())
        assert head == self.head, f"cycle {self.cycle_count}: head {head}, expected {self.head}"
        expected = expected_folds(self.hist)
        for table, (got, want) in enumerate(zip(folds, expected)):
            assert got == want, f"cycle {self.cycle_count}: T{table + 1} folds {got}, expected {want}"
        self.checks += 1
        return seen.to_unsigned()

    def random_bits(self):
        count = self.rng.choice([0, 1, 1, 2, 2, 2])
        return [self.rng.getrandbits(1) for _ in range(count)]

    def random_slots(self):
        count = self.rng.choice([0, 1, 2, 2, 2])
        offsets = sorted(self.rng.sample(range(16), count))
        return [(offset, self.rng.random() < 0.8) for offset in offsets]

    def redirect_candidates(self):
        return [
            block
            for block in self.live
            if block.s3_cycle is not None and block.s3_cycle < self.cycle_count
        ]

    def random_redirect(self, block):
        if self.rng.random() < 0.7 and block.slots:
            offset = self.rng.choice(block.slots)[0]
        else:
            offset = self.rng.randrange(16)
        kind = CFI_COND if self.rng.random() < 0.6 else self.rng.choice(OTHER_KINDS)
        taken = self.rng.getrandbits(1)
        voided = int(kind == CFI_NONE and self.rng.random() < 0.5)
        return offset, kind, taken, voided

    async def step(self, fire=None, override=None, redirect=None, commit=False):
        """One cycle. fire: bits of a new s0 block; override: final bits of
        the s2 block; redirect: (block, offset, kind, taken, voided)."""
        snap = self.check()
        self.idle()
        four_bits = False

        # Commit the oldest block once its checkpoint is written, unless it
        # is the one being redirected
        redirected = redirect[0] if redirect is not None else None
        if commit and self.live and self.live[0].s3_cycle is not None and self.live[0] is not redirected:
            self.live.pop(0)

        squash_all = redirect is not None
        if redirect is not None:
            block, offset, kind, taken, voided = redirect
            bits = actual_bits(block.slots, offset, kind, taken, voided)
            self.dut.ftq_hist_restore_i.value = pack_restore(block.idx, offset, kind, taken, voided)
            self.hist = block.hist
            self.head = block.head
            self.shift(bits)
            position = self.live.index(block)
            self.live = self.live[: position + (0 if voided else 1)]
            self.next_idx = block.idx if voided else (block.idx + 1) % FTQ_DEPTH
            self.stats["redirect"] += 1
            self.stats["voided"] += voided
            self.pending_restore_count = len(bits)
        elif override is not None:
            block = self.s2
            self.dut.pred_hist_s2_override_i.value = 1
            self.dut.pred_hist_s2_snap_i.value = block.snap
            self.dut.pred_hist_s2_bits_i.value = pack_bits(override)
            block.bits = override
            self.hist = block.hist
            self.head = block.head
            self.shift(override)
            position = self.live.index(block)
            self.live = self.live[: position + 1]
            self.next_idx = (block.idx + 1) % FTQ_DEPTH
            self.stats["override"] += 1
        elif fire is not None:
            block = Block(self.next_idx, snap, self.hist, self.head, fire, self.random_slots())
            self.dut.pred_hist_s0_fire_i.value = 1
            self.dut.pred_hist_s0_bits_i.value = pack_bits(fire)
            self.shift(fire)
            self.stats["bits"] += len(fire)
            self.live.append(block)
            self.next_idx = (self.next_idx + 1) % FTQ_DEPTH
            self.stats["fire"] += 1
            if self.restore_last_cycle and self.pending_restore_count + len(fire) == 4:
                four_bits = True
                self.stats["restore_four"] += 1
            if self.last_was_four and len(fire) == 2:
                self.stats["restore_four_then_two"] += 1

        # Write the s3 block's checkpoint unless a redirect squashes it
        if self.s3 is not None and not squash_all:
            self.dut.pred_hist_s3_valid_i.value = 1
            self.dut.pred_hist_s3_idx_i.value = self.s3.idx
            self.dut.pred_hist_s3_snap_i.value = self.s3.snap
            self.dut.pred_hist_s3_layout_i.value = pack_layout(self.s3.slots)
            self.s3.s3_cycle = self.cycle_count

        # Advance the stages
        if squash_all:
            self.s1 = self.s2 = self.s3 = None
        elif override is not None:
            self.s3 = self.s2
            self.s2 = None
            self.s1 = None
        else:
            self.s3 = self.s2
            self.s2 = self.s1
            self.s1 = self.live[-1] if fire is not None else None

        self.last_was_four = four_bits
        self.restore_last_cycle = redirect is not None
        await FallingEdge(self.dut.clk_i)
        self.cycle_count += 1

    async def random_cycle(self, redirect_rate=0.04, override_rate=0.15, fire_rate=0.8):
        commit = self.rng.random() < 0.45
        candidates = self.redirect_candidates()
        if candidates and self.rng.random() < redirect_rate:
            block = self.rng.choice(candidates)
            await self.step(redirect=(block, *self.random_redirect(block)), commit=commit)
            return
        if self.s2 is not None and self.rng.random() < override_rate:
            bits = self.random_bits()
            while bits == self.s2.bits:
                bits = self.random_bits()
            await self.step(override=bits, commit=commit)
            return
        if len(self.live) < LIVE_LIMIT and self.rng.random() < fire_rate:
            await self.step(fire=self.random_bits(), commit=commit)
            return
        await self.step(commit=commit)

    def report(self, label):
        self.dut._log.info("%s: %d cycles, %d snapshot checks, %s", label, self.cycle_count, self.checks, self.stats)


@cocotb.test()
async def shifts_only(dut):
    """Blocks shift their bits with no restore, past several history wraps."""
    bench = Bench(dut, 1)
    await bench.start()
    for _ in range(3000):
        commit = bench.rng.random() < 0.6
        fire = bench.random_bits() if len(bench.live) < LIVE_LIMIT and bench.rng.random() < 0.9 else None
        await bench.step(fire=fire, commit=commit)
    bench.report("shifts")
    assert bench.stats["bits"] > 2 * GHR_LEN


@cocotb.test()
async def redirect_four_bits(dut):
    """A redirect shifts two actual bits, the corrected block two more, and
    the next block two more, which needs the fifth and sixth stored bits."""
    bench = Bench(dut, 2)
    await bench.start()
    for round_idx in range(40):
        # Build a history and a live block with two conditional slots
        for _ in range(bench.rng.randrange(5, 60)):
            await bench.step(fire=bench.random_bits(), commit=len(bench.live) > 20)
        target_bits = [bench.rng.getrandbits(1), bench.rng.getrandbits(1)]
        await bench.step(fire=target_bits, commit=True)
        target = bench.live[-1]
        target.slots = [(3, True), (9, True)]
        for _ in range(bench.rng.randrange(4, 12)):
            await bench.step(fire=bench.random_bits())
        taken = round_idx % 2
        await bench.step(redirect=(target, 9, CFI_COND, taken, 0))
        await bench.step(fire=[bench.rng.getrandbits(1), bench.rng.getrandbits(1)])
        await bench.step(fire=[bench.rng.getrandbits(1), bench.rng.getrandbits(1)])
        await bench.step(fire=[bench.rng.getrandbits(1), bench.rng.getrandbits(1)])
        await bench.step()
        await bench.step(fire=[1, 0])
    bench.report("redirect four bits")
    assert bench.stats["restore_four_then_two"] == 40


@cocotb.test()
async def override_then_shift(dut):
    """An override restores its s2 snapshot and the next blocks shift on top."""
    bench = Bench(dut, 3)
    await bench.start()
    for _ in range(60):
        for _ in range(bench.rng.randrange(3, 30)):
            await bench.step(fire=bench.random_bits(), commit=len(bench.live) > 30)
        await bench.step(override=[bench.rng.getrandbits(1), bench.rng.getrandbits(1)])
        await bench.step(fire=[bench.rng.getrandbits(1), bench.rng.getrandbits(1)])
        await bench.step(fire=[bench.rng.getrandbits(1), bench.rng.getrandbits(1)])
        await bench.step()
        await bench.step(fire=bench.random_bits())
    bench.report("override")
    assert bench.stats["override"] == 60


@cocotb.test()
async def random_traffic(dut):
    """Random shifts, overrides, redirects and commits with a full queue."""
    bench = Bench(dut, 4)
    await bench.start()
    for _ in range(12000):
        await bench.random_cycle()
    bench.report("random")
    assert bench.stats["redirect"] > 200
    assert bench.stats["override"] > 500
    assert bench.stats["voided"] > 10
    assert bench.stats["restore_four"] > 5


@cocotb.test()
async def back_to_back_redirects(dut):
    """Redirects in consecutive cycles, each replacing the last."""
    bench = Bench(dut, 5)
    await bench.start()
    for _ in range(80):
        for _ in range(bench.rng.randrange(10, 40)):
            await bench.step(fire=bench.random_bits(), commit=len(bench.live) > 40)
        for _ in range(bench.rng.randrange(2, 4)):
            candidates = bench.redirect_candidates()
            if not candidates:
                break
            block = bench.rng.choice(candidates)
            await bench.step(redirect=(block, *bench.random_redirect(block)))
        await bench.step(fire=bench.random_bits())
    bench.report("back to back")
    assert bench.stats["redirect"] > 160


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset in mid-traffic clears the history, and a block fires in the
    first cycle after it."""
    bench = Bench(dut, 6)
    await bench.start()
    for round_idx in range(5):
        for _ in range(bench.rng.randrange(200, 600)):
            await bench.random_cycle()
        dut._log.info("reset %d after %d cycles", round_idx, bench.cycle_count)
        await bench.reset(cycles=bench.rng.randrange(1, 4))
        await bench.step(fire=[1, 1])
        await bench.step(fire=[0, 1])
    for _ in range(300):
        await bench.random_cycle()
    bench.report("reset")
