"""Bench of the prefetch scan: queue pointers, read port, probe port and a cache that answers."""

import random

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from pf_model import (
    IDX_MASK,
    MISSING,
    PROBE_LATENCY,
    PTR_MASK,
    Entry,
    Inputs,
    ScanModel,
    pack_ptrs,
    pack_rsp,
    unpack_events,
    unpack_line,
)

CLOCK_NS = 10
PROGRESS_CYCLES = 2000


def translate(line):
    """Physical line that the cache reports for a virtual line."""
    return (line << 4) | 0xA


class Queue:
    """The queue side: 64 entries and the fetch and final pointers."""

    def __init__(self):
        self.entries = [Entry(0) for _ in range(64)]
        self.fetch_ptr = 0
        self.final_ptr = 0

    def entry(self, idx):
        return self.entries[idx & IDX_MASK]

    def append(self, entry):
        """Write the entry at the final pointer and make it final."""
        self.entries[self.final_ptr & IDX_MASK] = entry
        self.final_ptr = (self.final_ptr + 1) & PTR_MASK

    def fetch(self, count=1):
        self.fetch_ptr = (self.fetch_ptr + count) & PTR_MASK

    def redirect(self, ptr):
        """Roll the queue back to ptr, as a redirect does to both pointers."""
        self.fetch_ptr = ptr & PTR_MASK
        self.final_ptr = ptr & PTR_MASK

    def live(self):
        return (self.final_ptr - self.fetch_ptr) & PTR_MASK


class PfBench:
    def __init__(self, dut, name, seed=1):
        self.dut = dut
        self.name = name
        self.log = dut._log
        self.rng = random.Random(seed)
        self.queue = Queue()
        self.model = ScanModel()
        self.cycle = 0
        self.rst_n = 0
        self.pf_en = 1
        self.room = 1
        self.ready = 1
        self.inval = 0
        # Outcome and physical line for a probed virtual line
        self.outcome_of = lambda line: (MISSING, translate(line))
        self.pending = [None] * PROBE_LATENCY
        self.read_word = 0
        self.probes = []
        self.lines = []
        self.events = {"probe": 0, "present": 0, "no_xlate": 0}
        self.errors = 0

    async def start(self):
        self.log.info("%s: clock %d ns", self.name, CLOCK_NS)
        self.dut.rst_ni.value = 1
        self.drive(Inputs(rst_n=1, pf_en=0, room=0, ready=0))
        Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
        # Give reset an edge to act on before the first clock edge, because the flops start random
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 0
        await self.reset(3)

    async def reset(self, cycles=3):
        self.log.info("%s: cycle %d, reset for %d cycles", self.name, self.cycle, cycles)
        self.rst_n = 0
        await self.run(cycles)
        self.rst_n = 1

    def drive(self, inp):
        dut = self.dut
        dut.rst_ni.value = inp.rst_n
        dut.reg_pf_en_i.value = inp.pf_en
        dut.ftq_pf_ptrs_i.value = pack_ptrs(inp.fetch_ptr, inp.final_ptr)
        dut.ftq_pf_rd_entry_i.value = self.read_word
        dut.ic_bpu_probe_ready_i.value = inp.ready
        dut.ic_bpu_probe_rsp_valid_i.value = inp.rsp_valid
        dut.ic_bpu_probe_rsp_i.value = pack_rsp(inp.rsp_outcome, inp.rsp_pline)
        dut.mq_pf_room_i.value = inp.room
        dut.mq_pf_inval_i.value = inp.inval

    def compose(self):
        inp = Inputs(
            rst_n=self.rst_n,
            pf_en=self.pf_en,
            fetch_ptr=self.queue.fetch_ptr,
            final_ptr=self.queue.final_ptr,
            room=self.room,
            ready=self.ready,
            inval=self.inval,
        )
        answer = self.pending[-1] if self.rst_n else None
        if answer is not None:
            inp.rsp_valid = 1
            inp.rsp_outcome, inp.rsp_pline = answer
        return inp

    def expect(self, condition, message):
        if not condition:
            self.errors += 1
            self.log.error("%s cycle %d: %s", self.name, self.cycle, message)
            if self.errors >= 10:
                raise AssertionError(f"{self.name}: stopped after {self.errors} errors")

    def compare(self, exp, inp):
        dut = self.dut
        valid = int(dut.bpu_ic_probe_valid_o.value)
        self.expect(valid == exp.probe_valid, f"probe valid {valid}, expected {exp.probe_valid}")
        if valid and exp.probe_valid:
            line = int(dut.bpu_ic_probe_o.value)
            idx = int(dut.pf_trace_probe_idx_o.value)
            self.expect(line == exp.probe_line, f"probe line {line:#x}, expected {exp.probe_line:#x}")
            self.expect(idx == exp.probe_idx, f"probe of entry {idx}, expected {exp.probe_idx}")
        load = int(dut.pf_ftq_scan_load_o.value)
        self.expect(load == int(exp.load), f"scan load {load}, expected {int(exp.load)}")
        if exp.load:
            read_idx = int(dut.pf_ftq_rd_idx_o.value)
            self.expect(read_idx == exp.read_idx, f"read of entry {read_idx}, expected {exp.read_idx}")
        inflight = int(dut.pf_mq_inflight_o.value)
        due = int(dut.pf_mq_due_o.value)
        self.expect(inflight == exp.inflight, f"in flight {inflight}, expected {exp.inflight}")
        self.expect(due == exp.due, f"due {due}, expected {exp.due}")
        line = unpack_line(int(dut.pf_mq_line_o.value))
        if exp.line["valid"]:
            self.expect(line == exp.line, f"line to the queue {line}, expected {exp.line}")
        else:
            self.expect(line["valid"] == 0, f"line to the queue {line} not expected")
        events = unpack_events(int(dut.pf_reg_events_o.value))
        self.expect(events == exp.events, f"events {events}, expected {exp.events}")

    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        inp = self.compose()
        self.drive(inp)
        await ReadOnly()
        exp = self.model.evaluate(inp, self.queue.entry)
        if inp.rst_n:
            self.compare(exp, inp)
        else:
            self.expect(int(dut.bpu_ic_probe_valid_o.value) == 0, "probe valid in reset")
        fire = inp.rst_n and exp.probe_valid and inp.ready
        if fire:
            self.probes.append((self.cycle, exp.probe_idx, exp.probe_line))
        if exp.line["valid"]:
            self.lines.append((self.cycle, exp.line["idx"], exp.line["pline"]))
        for name, value in exp.events.items():
            self.events[name] += value

        # The cache answers each probe it took, and forgets them all in reset
        answer = self.outcome_of(exp.probe_line) if fire else None
        self.pending = [answer] + self.pending[:-1] if inp.rst_n else [None] * len(self.pending)

        # The queue registers the entry named this cycle when the scan loads
        if int(dut.pf_ftq_scan_load_o.value):
            self.read_word = self.queue.entry(int(dut.pf_ftq_rd_idx_o.value)).pack()
        self.last = (inp, exp)
        self.cycle += 1
        if self.cycle % PROGRESS_CYCLES == 0:
            self.log.info("%s: cycle %d, %d probes", self.name, self.cycle, len(self.probes))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await self.step()
        if not predicate():
            raise AssertionError(f"{self.name}: no {what} within {limit} cycles")

    def probed_since(self, cycle):
        return [(idx, line) for when, idx, line in self.probes if when >= cycle]

    def summary(self):
        self.log.info(
            "%s: %d cycles, %d probes, %d lines to the queue, events %s",
            self.name, self.cycle, len(self.probes), len(self.lines), self.events,
        )
        if self.errors:
            raise AssertionError(f"{self.name}: {self.errors} mismatches")
