"""Memory wrapper tests."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

CLOCK_PERIOD_NS = 2


class RamModel:
    """One-read one-write memory with a bit mask, read before write."""

    def __init__(self, depth, width):
        self.depth = depth
        self.full = (1 << width) - 1
        self.rows = [0] * depth
        self.known = [0] * depth
        self.out = 0
        self.out_known = 0

    def step(self, rd_en, rd_addr, wr_en, wr_addr, wr_data, wr_mask):
        if rd_en:
            self.out = self.rows[rd_addr]
            self.out_known = self.known[rd_addr]
        if wr_en:
            keep = ~wr_mask & self.full
            self.rows[wr_addr] = (self.rows[wr_addr] & keep) | (wr_data & wr_mask)
            self.known[wr_addr] |= wr_mask


class Bench:
    """Drives the wrapper on the falling edge and checks it against the model."""

    def __init__(self, dut, seed_salt):
        self.dut = dut
        self.depth = int(os.environ["RAM_DEPTH"])
        self.width = len(dut.rd_data_o)
        self.full = (1 << self.width) - 1
        self.model = RamModel(self.depth, self.width)
        self.rng = random.Random(cocotb.RANDOM_SEED + seed_salt)
        self.checks = 0
        self.full_checks = 0

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start())
        self.idle()
        await FallingEdge(self.dut.clk_i)

    def idle(self):
        self.dut.rd_en_i.value = 0
        self.dut.rd_addr_i.value = 0
        self.dut.wr_en_i.value = 0
        self.dut.wr_addr_i.value = 0
        self.dut.wr_data_i.value = 0
        self.dut.wr_mask_i.value = 0

    def check(self):
        seen = self.dut.rd_data_o.value
        known = self.model.out_known
        if known == 0:
            return
        got = seen.to_unsigned() if seen.is_resolvable else None
        assert got is not None, f"read data unresolved: {seen}"
        expected = self.model.out & known
        assert got & known == expected, (
            f"read data {got:#x}, expected {expected:#x} under mask {known:#x}"
        )
        self.checks += 1
        if known == self.full:
            self.full_checks += 1

    async def cycle(self, rd=None, wr=None):
        """Check the output, apply one cycle of inputs and wait for it to pass."""
        self.check()
        rd_en = rd is not None
        wr_en = wr is not None
        rd_addr = rd if rd_en else 0
        wr_addr, wr_data, wr_mask = wr if wr_en else (0, 0, 0)
        self.dut.rd_en_i.value = int(rd_en)
        self.dut.rd_addr_i.value = rd_addr
        self.dut.wr_en_i.value = int(wr_en)
        self.dut.wr_addr_i.value = wr_addr
        self.dut.wr_data_i.value = wr_data
        self.dut.wr_mask_i.value = wr_mask
        self.model.step(rd_en, rd_addr, wr_en, wr_addr, wr_data, wr_mask)
        await FallingEdge(self.dut.clk_i)

    async def fill(self):
        """Write a distinct word to every row with a full mask."""
        for row in range(self.depth):
            await self.cycle(wr=(row, self.rng.getrandbits(self.width), self.full))

    def word(self):
        return self.rng.getrandbits(self.width)


@cocotb.test()
async def mapping(dut):
    """The array is built from the expected storage."""
    expected = os.environ["RAM_MAPPING"]
    depth = int(os.environ["RAM_DEPTH"])
    width = len(dut.rd_data_o)
    dut._log.info("checking %s mapping of %d x %d", expected, depth, width)
    if expected == "flop":
        assert hasattr(dut, "g_flop"), "flop array missing"
        assert not hasattr(dut, "g_macro"), "macro array built for a small memory"
        return

    assert hasattr(dut, "g_macro"), "macro array missing"
    assert not hasattr(dut, "g_flop"), "flop array built for a large memory"
    tile_depth = 64
    banks = depth // tile_depth
    columns = (width + 63) // 64
    for bank in range(banks):
        for column in range(columns):
            tile = dut.g_macro.g_bank[bank].g_column[column]
            assert hasattr(tile, "u_macro"), f"tile {bank},{column} missing"
    dut._log.info("found %d banks of %d columns", banks, columns)


@cocotb.test()
async def every_row(dut):
    """Each row keeps its own word, so banks and columns are wired apart."""
    bench = Bench(dut, 1)
    await bench.start()
    dut._log.info("writing %d rows", bench.depth)
    await bench.fill()
    dut._log.info("reading them back")
    for row in range(bench.depth):
        await bench.cycle(rd=row)
    await bench.cycle()
    assert bench.full_checks == bench.depth


@cocotb.test()
async def same_row_read_write(dut):
    """A read and a write of one row in one cycle return the old word."""
    bench = Bench(dut, 2)
    await bench.start()
    await bench.fill()
    rows = [0, bench.depth - 1] + bench.rng.sample(range(bench.depth), 8)
    for row in rows:
        old = bench.model.rows[row]
        new = bench.word()
        await bench.cycle(rd=row, wr=(row, new, bench.full))
        bench.check()
        assert bench.model.out == old
        await bench.cycle(rd=row)
        bench.check()
        assert bench.model.out == new
        await bench.cycle()
    dut._log.info("checked %d same-cycle collisions", len(rows))
    assert bench.full_checks >= 2 * len(rows)


@cocotb.test()
async def masked_writes(dut):
    """Only the bits under the mask change."""
    bench = Bench(dut, 3)
    await bench.start()
    await bench.fill()
    patterns = [
        bench.full,
        0,
        int("01" * bench.width, 2) & bench.full,
        int("10" * bench.width, 2) & bench.full,
        1,
        1 << (bench.width - 1),
    ]
    for row in bench.rng.sample(range(bench.depth), 6):
        for mask in patterns:
            await bench.cycle(wr=(row, bench.word(), mask))
            await bench.cycle(rd=row)
            await bench.cycle()
    for _ in range(200):
        row = bench.rng.randrange(bench.depth)
        await bench.cycle(wr=(row, bench.word(), bench.word()))
        await bench.cycle(rd=row)
    await bench.cycle()
    dut._log.info("checked %d masked reads", bench.full_checks)
    assert bench.full_checks >= 236


@cocotb.test()
async def read_hold(dut):
    """Read data stays until the next read, across writes and banks."""
    bench = Bench(dut, 4)
    await bench.start()
    await bench.fill()
    for _ in range(20):
        row = bench.rng.randrange(bench.depth)
        await bench.cycle(rd=row)
        for _ in range(bench.rng.randrange(1, 6)):
            target = row if bench.rng.random() < 0.5 else bench.rng.randrange(bench.depth)
            await bench.cycle(wr=(target, bench.word(), bench.full))
        for _ in range(3):
            await bench.cycle()
    dut._log.info("checked %d held reads", bench.full_checks)
    assert bench.full_checks >= 20 * 4


@cocotb.test()
async def random_traffic(dut):
    """Random reads and masked writes, often on one row."""
    bench = Bench(dut, 5)
    await bench.start()
    await bench.fill()
    hot = bench.rng.sample(range(bench.depth), min(4, bench.depth))
    cycles = 3000
    for _ in range(cycles):
        rd = None
        wr = None
        if bench.rng.random() < 0.6:
            rd = bench.rng.choice(hot) if bench.rng.random() < 0.5 else bench.rng.randrange(bench.depth)
        if bench.rng.random() < 0.6:
            row = bench.rng.choice(hot) if bench.rng.random() < 0.5 else bench.rng.randrange(bench.depth)
            mask = bench.full if bench.rng.random() < 0.3 else bench.word()
            wr = (row, bench.word(), mask)
        await bench.cycle(rd=rd, wr=wr)
    await bench.cycle()
    dut._log.info("checked %d of %d cycles", bench.full_checks, cycles)
    assert bench.full_checks >= cycles // 2
