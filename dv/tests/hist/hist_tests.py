"""History manager tests against a direct fold of a bit-list history and a
path history stepped by the rules of the specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

CLOCK_PERIOD_NS = 2

# TAGE table history lengths and tag widths, T1 to T6
TABLES = [(4, 8), (11, 9), (30, 10), (84, 11), (232, 12), (640, 13)]
IDX_WIDTH = 9
TAG_MAX = 13

# ITP table history lengths and tag widths, T1 to T5
ITP_TABLES = [(4, 9), (14, 10), (51, 11), (180, 12), (640, 13)]
ITP_IDX_WIDTH = 8
ITP_TAG_MAX = 13

GHR_LEN = 1024
HIST_KEEP = 1024
FTQ_DEPTH = 64
LIVE_LIMIT = 62
OUT_BITS = 6

PATH_WIDTH = 16
PATH_MASK = (1 << PATH_WIDTH) - 1
PC_WIDTH = 38

CFI_NONE = 0
CFI_COND = 1
CFI_JUMP = 2
CFI_IJUMP = 3
CFI_ICALL = 7
OTHER_KINDS = [0, 2, 3, 4, 5, 6, 7]

# Packed widths, first field in the most significant bits
FOLD_WIDTH = IDX_WIDTH + TAG_MAX + (TAG_MAX - 1)
FOLDS_WIDTH = FOLD_WIDTH * len(TABLES)
OUTGOING_WIDTH = OUT_BITS * len(TABLES)
ITP_FOLD_WIDTH = ITP_IDX_WIDTH + ITP_TAG_MAX + (ITP_TAG_MAX - 1)
ITP_FOLDS_WIDTH = ITP_FOLD_WIDTH * len(ITP_TABLES)
ITP_OUTGOING_WIDTH = OUT_BITS * len(ITP_TABLES)
SNAP_WIDTH = 10 + FOLDS_WIDTH + OUTGOING_WIDTH + ITP_FOLDS_WIDTH + ITP_OUTGOING_WIDTH + PATH_WIDTH
RESTORE_WIDTH = 1 + 6 + 4 + 3 + 1 + 1 + 1 + 2 * PC_WIDTH


def fold(hist, length, width):
    """XOR of h_j * 2^(j mod width) over the newest length bits."""
    bits = hist & ((1 << length) - 1)
    mask = (1 << width) - 1
    result = 0
    while bits:
        result ^= bits & mask
        bits >>= width
    return result


def expected_folds(hist, tables=TABLES, idx_width=IDX_WIDTH):
    folds = []
    for length, tag_width in tables:
        folds.append(
            (fold(hist, length, idx_width), fold(hist, length, tag_width), fold(hist, length, tag_width - 1))
        )
    return folds


def path_bits(target):
    """Two bits folded from the low eight bits of a taken target."""
    return (target ^ (target >> 2) ^ (target >> 4) ^ (target >> 6)) & 3


def path_shift(path, taken, target):
    """P <- (P * 4 + f(t)) mod 2^16 for a taken block, unchanged otherwise."""
    return ((path << 2) | path_bits(target)) & PATH_MASK if taken else path


def take_field(value, position, width):
    return (value >> position) & ((1 << width) - 1), position + width


def unpack_folds(bits, count, idx_width, tag_max):
    folds = []
    fold_width = idx_width + 2 * tag_max - 1
    for table in range(count):
        word = (bits >> (fold_width * table)) & ((1 << fold_width) - 1)
        idx = word >> (tag_max + tag_max - 1)
        tag = (word >> (tag_max - 1)) & ((1 << tag_max) - 1)
        tag_short = word & ((1 << (tag_max - 1)) - 1)
        folds.append((idx, tag, tag_short))
    return folds


def unpack_snap(value):
    """hist_snap_t: head, folds, outgoing, itp_folds, itp_outgoing, path."""
    position = 0
    path, position = take_field(value, position, PATH_WIDTH)
    itp_outgoing, position = take_field(value, position, ITP_OUTGOING_WIDTH)
    itp_bits, position = take_field(value, position, ITP_FOLDS_WIDTH)
    outgoing, position = take_field(value, position, OUTGOING_WIDTH)
    folds_bits, position = take_field(value, position, FOLDS_WIDTH)
    head = value >> position
    return {
        "head": head,
        "folds": unpack_folds(folds_bits, len(TABLES), IDX_WIDTH, TAG_MAX),
        "outgoing": outgoing,
        "itp_folds": unpack_folds(itp_bits, len(ITP_TABLES), ITP_IDX_WIDTH, ITP_TAG_MAX),
        "itp_outgoing": itp_outgoing,
        "path": path,
    }


def pack_path_step(taken, target):
    """path_step_t: taken, then the 38-bit target."""
    return (int(taken) << PC_WIDTH) | target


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


def pack_restore(idx, offset, kind, taken, voided, rvc=0, pc=0, target=0):
    """restore_t: valid, idx, offset, kind, taken, rvc, voided, then the
    instruction address and the correct next PC (38 bits each)."""
    head = (1 << 16) | (idx << 10) | (offset << 6) | (kind << 3) | (taken << 2) | (rvc << 1) | voided
    return (head << (2 * PC_WIDTH)) | (pc << PC_WIDTH) | target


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
    def __init__(self, idx, snap, hist, head, path, bits, slots):
        self.idx = idx
        self.snap = snap
        self.hist = hist
        self.head = head
        self.path = path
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
            "path_taken": 0,
            "restore_path_taken": 0,
            "override_path_taken": 0,
        }
        self.clear_model()

    def clear_model(self):
        self.hist = 0
        self.head = 0
        self.path = 0
        self.live = []
        self.next_idx = 0
        self.s1 = None
        self.s2 = None
        self.s3 = None
        self.restore_last_cycle = False
        self.restore_next = 0
        self.pending_restore_count = 0
        self.last_was_four = False

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start())
        self.idle()
        cocotb.start_soon(self.restore_register())
        await self.reset()

    async def restore_register(self):
        """Hand each cycle's redirect to the restore port at the clock edge,
        as the queue's register does, and clear the port a cycle later."""
        while True:
            await RisingEdge(self.dut.clk_i)
            self.dut.ftq_hist_restore_i.value = self.restore_next
            self.restore_next = 0

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        self.idle()
        self.restore_next = 0
        self.dut.ftq_hist_restore_i.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.clear_model()
        await FallingEdge(self.dut.clk_i)

    def idle(self):
        """Quiet controls. The path inputs carry taken steps that the
        history manager must ignore while s0 and the override are low."""
        self.dut.pred_hist_s0_fire_i.value = 0
        self.dut.pred_hist_s0_bits_i.value = 0
        self.dut.pred_hist_s0_path_i.value = pack_path_step(1, self.rng.getrandbits(PC_WIDTH))
        self.dut.pred_hist_s2_override_i.value = 0
        self.dut.pred_hist_s2_snap_i.value = 0
        self.dut.pred_hist_s2_bits_i.value = 0
        self.dut.pred_hist_s2_path_i.value = pack_path_step(1, self.rng.getrandbits(PC_WIDTH))
        self.dut.pred_hist_s3_valid_i.value = 0
        self.dut.pred_hist_s3_idx_i.value = 0
        self.dut.pred_hist_s3_snap_i.value = 0
        self.dut.pred_hist_s3_layout_i.value = 0
        self.dut.ftq_hist_read_valid_i.value = 0
        self.dut.ftq_hist_read_idx_i.value = 0

    def shift(self, bits):
        for bit in bits:
            self.hist = ((self.hist << 1) | bit) & ((1 << HIST_KEEP) - 1)
            self.head = (self.head - 1) % GHR_LEN

    def check(self):
        seen = self.dut.hist_pred_s0_snap_o.value
        cycle = self.cycle_count
        assert len(seen) == SNAP_WIDTH, f"snapshot is {len(seen)} bits, expected {SNAP_WIDTH}"
        assert len(self.dut.ftq_hist_restore_i) == RESTORE_WIDTH, "restore_t width changed"
        assert seen.is_resolvable, f"cycle {cycle}: snapshot unresolved"
        snap = unpack_snap(seen.to_unsigned())
        assert snap["head"] == self.head, f"cycle {cycle}: head {snap['head']}, expected {self.head}"
        expected = expected_folds(self.hist)
        for table, (got, want) in enumerate(zip(snap["folds"], expected)):
            assert got == want, f"cycle {cycle}: T{table + 1} folds {got}, expected {want}"
        expected = expected_folds(self.hist, ITP_TABLES, ITP_IDX_WIDTH)
        for table, (got, want) in enumerate(zip(snap["itp_folds"], expected)):
            assert got == want, f"cycle {cycle}: ITP T{table + 1} folds {got}, expected {want}"
        assert snap["path"] == self.path, f"cycle {cycle}: path {snap['path']:#06x}, expected {self.path:#06x}"
        assert snap["outgoing"] == 0 and snap["itp_outgoing"] == 0, f"cycle {cycle}: snapshot has outgoing bits"
        self.checks += 1
        return seen.to_unsigned()

    def random_bits(self):
        count = self.rng.choice([0, 1, 1, 2, 2, 2])
        return [self.rng.getrandbits(1) for _ in range(count)]

    def random_path_step(self, taken_rate=0.6):
        return (int(self.rng.random() < taken_rate), self.rng.getrandbits(PC_WIDTH))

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
        """Offset, kind, taken, voided and correct next PC of a redirect.
        Jumps and calls are taken, and a non-CFI carries a random taken flag
        that must not step the path."""
        if self.rng.random() < 0.7 and block.slots:
            offset = self.rng.choice(block.slots)[0]
        else:
            offset = self.rng.randrange(16)
        kind = CFI_COND if self.rng.random() < 0.6 else self.rng.choice(OTHER_KINDS)
        if kind in (CFI_COND, CFI_NONE):
            taken = self.rng.getrandbits(1)
        else:
            taken = int(self.rng.random() < 0.9)
        voided = int(kind == CFI_NONE and self.rng.random() < 0.5)
        return offset, kind, taken, voided, self.rng.getrandbits(PC_WIDTH)

    async def step(self, fire=None, override=None, redirect=None, commit=False, fire_path=None, override_path=None):
        """One cycle. fire: bits of a new s0 block, with fire_path its
        (taken, next PC) guess; override: final bits of the s2 block, with
        override_path its final step; redirect: (block, offset, kind, taken,
        voided, target). Path steps left out are drawn at random, and so is
        the redirected instruction's own address, which the history ignores."""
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
            block, offset, kind, taken, voided, target = redirect
            bits = actual_bits(block.slots, offset, kind, taken, voided)
            self.dut.ftq_hist_read_valid_i.value = 1
            self.dut.ftq_hist_read_idx_i.value = block.idx
            self.restore_next = pack_restore(
                block.idx, offset, kind, taken, voided, pc=self.rng.getrandbits(PC_WIDTH), target=target
            )
            self.hist = block.hist
            self.head = block.head
            self.shift(bits)
            path_taken = bool(taken) and kind != CFI_NONE and not voided
            self.path = path_shift(block.path, path_taken, target)
            self.stats["restore_path_taken"] += path_taken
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
            path_taken, target = override_path if override_path is not None else self.random_path_step()
            self.dut.pred_hist_s2_path_i.value = pack_path_step(path_taken, target)
            block.bits = override
            self.hist = block.hist
            self.head = block.head
            self.shift(override)
            self.path = path_shift(block.path, path_taken, target)
            self.stats["override_path_taken"] += path_taken
            position = self.live.index(block)
            self.live = self.live[: position + 1]
            self.next_idx = (block.idx + 1) % FTQ_DEPTH
            self.stats["override"] += 1
        elif fire is not None:
            block = Block(self.next_idx, snap, self.hist, self.head, self.path, fire, self.random_slots())
            path_taken, target = fire_path if fire_path is not None else self.random_path_step()
            self.dut.pred_hist_s0_fire_i.value = 1
            self.dut.pred_hist_s0_bits_i.value = pack_bits(fire)
            self.dut.pred_hist_s0_path_i.value = pack_path_step(path_taken, target)
            self.shift(fire)
            self.path = path_shift(self.path, path_taken, target)
            self.stats["path_taken"] += path_taken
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
        await bench.step(redirect=(target, 9, CFI_COND, taken, 0, bench.rng.getrandbits(PC_WIDTH)))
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
    assert bench.stats["restore_path_taken"] > 100
    assert bench.stats["override_path_taken"] > 200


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
    assert bench.stats["restore_path_taken"] > 60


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


def folded_target(rng, value):
    """A random target whose low eight bits fold to value: the pairs are
    drawn at random and the lowest pair makes their XOR come out."""
    pairs = [rng.getrandbits(2) for _ in range(3)]
    low = value ^ pairs[0] ^ pairs[1] ^ pairs[2]
    byte = low | (pairs[0] << 2) | (pairs[1] << 4) | (pairs[2] << 6)
    return (rng.getrandbits(PC_WIDTH - 8) << 8) | byte


def path_of(steps):
    """Path after the given two-bit steps, newest last, written out from P * 4 + f."""
    value = 0
    for bits in steps:
        value = (value * 4 + bits) % (1 << PATH_WIDTH)
    return value


def seen_path(dut):
    return unpack_snap(dut.hist_pred_s0_snap_o.value.to_unsigned())["path"]


@cocotb.test()
async def path_directed(dut):
    """Taken guesses shift two target bits each, not-taken guesses and idle
    cycles leave the path alone, and an override redoes the s2 block's step."""
    bench = Bench(dut, 7)
    await bench.start()
    steps = [1, 2, 3, 0, 3, 2, 1, 1, 2, 0]
    for bits in steps:
        await bench.step(fire=[], fire_path=(1, folded_target(bench.rng, bits)), commit=True)
    assert seen_path(dut) == path_of(steps), f"path {seen_path(dut):#06x} after {steps}"
    dut._log.info("path %#06x after %d taken guesses", seen_path(dut), len(steps))

    # Not-taken guesses and idle cycles keep the path
    for _ in range(4):
        await bench.step(fire=[1], fire_path=(0, bench.rng.getrandbits(PC_WIDTH)), commit=True)
        await bench.step(commit=True)
    assert seen_path(dut) == path_of(steps)

    # An override replaces the s2 block's guessed step and drops the younger one
    for round_idx in range(8):
        await bench.step(fire=[], fire_path=(1, folded_target(bench.rng, 3)), commit=True)
        steps.append(3)
        await bench.step(fire=[], fire_path=(1, folded_target(bench.rng, 2)), commit=True)
        final_taken = round_idx % 2
        final_bits = (round_idx // 2) % 4
        await bench.step(override=[], override_path=(final_taken, folded_target(bench.rng, final_bits)), commit=True)
        if final_taken:
            steps[-1] = final_bits
        else:
            steps.pop()
        await bench.step(commit=True)
        assert seen_path(dut) == path_of(steps), f"round {round_idx}: path {seen_path(dut):#06x}, steps {steps}"
    bench.report("path directed")
    assert bench.stats["override"] == 8


@cocotb.test()
async def path_redirect_kinds(dut):
    """A redirect restores the checkpoint path and steps it with the redirect
    target only for a taken CFI that keeps its entry. The corrected block
    sees the restored path in the cycle after the redirect, and its own
    step lands on top of it."""
    bench = Bench(dut, 8)
    await bench.start()
    # kind, taken, voided, whether the path steps
    cases = [
        (CFI_COND, 1, 0, True),
        (CFI_COND, 0, 0, False),
        (CFI_JUMP, 1, 0, True),
        (CFI_IJUMP, 1, 0, True),
        (4, 1, 0, True),
        (5, 1, 0, True),
        (6, 1, 0, True),
        (CFI_ICALL, 1, 0, True),
        (CFI_NONE, 1, 0, False),
        (CFI_NONE, 1, 1, False),
    ]
    for round_idx in range(3):
        for kind, taken, voided, steps_path in cases:
            for _ in range(bench.rng.randrange(12, 30)):
                await bench.step(fire=bench.random_bits(), commit=len(bench.live) > 30)
            block = bench.rng.choice(bench.redirect_candidates())
            bits = bench.rng.getrandbits(2)
            target = folded_target(bench.rng, bits)
            offset = block.slots[-1][0] if block.slots else 15
            expected = ((block.path << 2) | bits) & PATH_MASK if steps_path else block.path
            await bench.step(redirect=(block, offset, kind, taken, voided, target))
            assert seen_path(dut) == expected, (
                f"kind {kind} taken {taken} voided {voided}: path {seen_path(dut):#06x}, expected {expected:#06x}"
            )
            corrected_bits = bench.rng.getrandbits(2)
            await bench.step(fire=bench.random_bits(), fire_path=(1, folded_target(bench.rng, corrected_bits)))
            expected = ((expected << 2) | corrected_bits) & PATH_MASK
            assert seen_path(dut) == expected, f"kind {kind}: corrected block's step lost"
        dut._log.info("redirect kinds, round %d done at cycle %d", round_idx, bench.cycle_count)
    bench.report("path redirect kinds")
    assert bench.stats["restore_path_taken"] == 3 * sum(case[3] for case in cases)


@cocotb.test()
async def itp_periodic_fold_zero(dut):
    """A history of period eight folds to zero in the 8-bit index register of
    the 640-bit ITP table, and stays exact through redirects onto it."""
    bench = Bench(dut, 9)
    await bench.start()
    pattern = [1, 0, 1, 1, 0, 0, 1, 0]
    for position in range(0, 720, 2):
        await bench.step(fire=[pattern[position % 8], pattern[(position + 1) % 8]], commit=True)
    await bench.step(commit=True)
    snap = unpack_snap(dut.hist_pred_s0_snap_o.value.to_unsigned())
    assert snap["itp_folds"][4][0] == 0, f"ITP T5 index fold {snap['itp_folds'][4][0]:#x}, expected 0"
    assert snap["folds"][5][0] != 0, "TAGE T6 index fold of the same history should not vanish"
    dut._log.info("ITP T5 folds %s after %d cycles", snap["itp_folds"][4], bench.cycle_count)

    # Redirect onto blocks of the periodic history and keep going
    for _ in range(40):
        for _ in range(bench.rng.randrange(6, 20)):
            position = bench.rng.randrange(8)
            await bench.step(fire=[pattern[position], pattern[(position + 1) % 8]], commit=len(bench.live) > 30)
        block = bench.rng.choice(bench.redirect_candidates())
        await bench.step(redirect=(block, *bench.random_redirect(block)))
    bench.report("periodic")
    assert bench.stats["redirect"] == 40
