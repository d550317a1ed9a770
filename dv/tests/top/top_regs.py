# Register tests of the top level

import os
import random
from collections import Counter
from dataclasses import dataclass

import cocotb

from model.control import PF_COUNTERS
from model import FTQ_DEPTH, FTQ_IDX_MASK, CfiKind, Commit, ErrKind, Redirect, TakenCfi

from top_apb import ApbAgent, ApbTransfer
from top_backend import Knobs
from top_bench import RESET, SWEEP, CheckFailure
from top_cases import Harness, make_bench
from top_signals import Ports

# Register map
ID = 0x000
CTRL = 0x004
CMD = 0x008
STATUS = 0x00C
ERR = 0x010
COUNTER_BASE = 0x040
ADDRESS_SPACE = 0x1000

ID_VALUE = 0x44420102
CTRL_ENABLES = 0x01F
CTRL_PF_EN = 0x020
CTRL_FREEZE = 0x100
CTRL_RESET = CTRL_ENABLES | CTRL_PF_EN
CTRL_MASK = CTRL_ENABLES | CTRL_PF_EN | CTRL_FREEZE
CMD_FLUSH = 0x1
CMD_CLEAR = 0x2
STATUS_BUSY = 0x1
STATUS_RUNNING = 0x2
ERR_REDIRECT = 0x1
ERR_COMMIT = 0x2
ERR_FILL = 0x4
ERR_BITS = ERR_REDIRECT | ERR_COMMIT | ERR_FILL
ERR_REDIRECT_SHIFT = 8
ERR_COMMIT_SHIFT = 16
ERR_FILL_SHIFT = 24
ERR_IDX_MASK = 0x3F
ERR_FILL_ID_MASK = 0xF

WORD_MASK = 0xFFFF_FFFF
COUNTER_MASK = (1 << 64) - 1
SWEEP_CYCLES = 512


# Counters by number, kind 7 after the release 1.0 counters
COUNTER_NAMES = (
    ("BLOCKS", "OVERRIDES")
    + tuple(f"REDIRECTS{kind}" for kind in range(7))
    + (
        "COMMITS",
        "BTB_ALLOCS",
        "TAGE_ALLOCS",
        "TAGE_ALLOC_FAILS",
        "USEFUL_RESETS",
        "LOOP_OVERRIDES",
        "LOOP_ALLOCS",
        "RAS_UNDERFLOWS",
        "REDIRECT_ERRORS",
        "COMMIT_ERRORS",
        "REDIRECTS7",
        "ITP_PROVIDED",
        "ITP_ALLOCS",
        "ITP_ALLOC_FAILS",
        "ITP_USEFUL_RESETS",
    )
    + PF_COUNTERS
)
LAST_ADDRESS = 0x14C

COUNTERS = {name: n for n, name in enumerate(COUNTER_NAMES)}
BLOCKS = COUNTERS["BLOCKS"]
COMMITS = COUNTERS["COMMITS"]
REDIRECT_ERRORS = COUNTERS["REDIRECT_ERRORS"]
COMMIT_ERRORS = COUNTERS["COMMIT_ERRORS"]


def redirect_counter(kind):
    return COUNTERS[f"REDIRECTS{int(kind)}"]


# Counters whose every event the testbench sees at the ports, cycle by cycle
PORT_COUNTED = frozenset(
    [BLOCKS, COMMITS, REDIRECT_ERRORS, COMMIT_ERRORS] + [redirect_counter(kind) for kind in CfiKind]
)

# Counters that stay at zero while no probe response, demand miss, fill or
# invalidation is driven, since no probe or L2 request is then ever taken
PREFETCH_COUNTED = frozenset(COUNTERS[name] for name in PF_COUNTERS)

# Error bit and index position of each error event
ERROR_FIELDS = {
    ErrKind.REDIRECT_IDX: (ERR_REDIRECT, ERR_REDIRECT_SHIFT, REDIRECT_ERRORS),
    ErrKind.COMMIT_IDX: (ERR_COMMIT, ERR_COMMIT_SHIFT, COMMIT_ERRORS),
}

TRANSFER_LIMIT = 64


def counter_lo(n):
    return COUNTER_BASE + 8 * n


def counter_hi(n):
    return COUNTER_BASE + 8 * n + 4


def register_names():
    names = {ID: "ID", CTRL: "CTRL", CMD: "CMD", STATUS: "STATUS", ERR: "ERR"}
    for n, name in enumerate(COUNTER_NAMES):
        names[counter_lo(n)] = f"CNT_LO[{n}] ({name})"
        names[counter_hi(n)] = f"CNT_HI[{n}]"
    return names


REGISTER_NAMES = register_names()
MAPPED = tuple(sorted(REGISTER_NAMES))


def register_name(addr):
    name = REGISTER_NAMES.get(addr & ~3, "unmapped")
    return f"{addr:#05x} {name}" + (" unaligned" if addr & 3 else "")


def decode_counter(addr):
    """(n, high half) of a counter address, or None."""
    offset = addr - COUNTER_BASE
    if addr & 3 or offset < 0 or offset >= 8 * len(COUNTER_NAMES):
        return None
    return offset // 8, bool(offset & 4)


class RegisterShadow:
    """Register state as the specification gives it, from the events seen at the ports.

    Counters that count what only the model knows are tracked as unknown
    once the start is taken, and are compared with the model at quiet points.
    """

    def __init__(self, prefetch_idle=True):
        self.prefetch_idle = prefetch_idle
        self.reset()

    def reset(self):
        self.ctrl = CTRL_RESET
        self.err = 0
        self.running = False
        self.counts = [0] * len(COUNTER_NAMES)
        self.exact = set(range(len(COUNTER_NAMES)))
        self.holding = 0
        self.sweep = None

    def start_sweep(self, first):
        self.sweep = (first, first + SWEEP_CYCLES)

    def busy(self, cycle):
        return self.sweep is not None and self.sweep[0] <= cycle < self.sweep[1]

    def read(self, addr, cycle):
        """(data, error) of a read whose setup phase is in cycle, data None where unknown."""
        if addr & 3 or addr not in REGISTER_NAMES:
            return 0, True
        if addr == ID:
            return ID_VALUE, False
        if addr == CTRL:
            return self.ctrl, False
        if addr == CMD:
            return 0, False
        if addr == STATUS:
            return (STATUS_BUSY if self.busy(cycle) else 0) | (STATUS_RUNNING if self.running else 0), False
        if addr == ERR:
            return self.err, False
        n, high = decode_counter(addr)
        if high:
            return self.holding, False

        # No run reaches 2^32 events, so every high half copied here is zero
        self.holding = self.counts[n] >> 32
        return (self.counts[n] & WORD_MASK if n in self.exact else None), False

    def end_cycle(self, cycle, events, errors, write, started):
        """Apply the events, the completed write and the errors of one cycle."""
        if not self.ctrl & CTRL_FREEZE:
            for n, count in events.items():
                self.counts[n] = (self.counts[n] + count) & COUNTER_MASK

        cleared = 0
        if write is not None and not write.addr & 3:
            data = write.wdata
            if write.addr == CTRL:
                self.ctrl = data & CTRL_MASK
            elif write.addr == CMD:
                if data & CMD_CLEAR:
                    self.counts = [0] * len(COUNTER_NAMES)
                if data & CMD_FLUSH and not self.busy(cycle):
                    self.start_sweep(cycle + 2)
            elif write.addr == ERR:
                cleared = data & ERR_BITS

        # An error in the cycle of the clearing write wins and takes its index
        value = self.err & ~cleared
        for kind, idx in errors:
            bit, shift, _ = ERROR_FIELDS[kind]
            if not self.err & bit or cleared & bit:
                value = (value & ~(ERR_IDX_MASK << shift)) | (idx << shift)
            value |= bit
        self.err = value

        if started and not self.running:
            self.running = True
            self.exact = set(PORT_COUNTED) | (PREFETCH_COUNTED if self.prefetch_idle else set())


@dataclass
class Injection:
    port: str
    make: object
    payload: object = None


class RecordingPorts(Ports):
    """Ports that keep the last sample for the register checks."""

    def sample(self):
        self.last = super().sample()
        return self.last


class RegisterHarness(Harness):
    """Harness with an APB requester and the register shadow checked in every cycle."""

    def __init__(self, dut, bench):
        super().__init__(dut, bench)
        self.ports = RecordingPorts(dut)
        # The bench drives and samples its own requester where it has one
        self.apb = getattr(bench, "apb", None)
        self.own_apb = self.apb is None
        if self.own_apb:
            self.apb = ApbAgent(self.log)
        # With a model of the cache and the L2 the bench counts the prefetch events
        self.shadow = RegisterShadow(prefetch_idle=getattr(bench, "memory", None) is None)
        self.expected = {}
        self.completed_seen = 0
        self.failures = []
        self.checked = Counter()
        self.cover = Counter()
        self.hold_start = False
        self.injections = {}
        self.scheduled = {}
        self.force_ready = set()
        self.resetting = False
        self.release_at = None
        self.start_cycle = None
        self.first_request_cycle = None

    # Cycle loop

    async def cycle_start(self):
        await super().cycle_start()
        if self.own_apb:
            for name, value in self.apb.drive().items():
                getattr(self.dut, name).value = value

    async def cycle_end(self):
        drive = self.drive
        bench = self.bench
        before = (bench.started, bench.stats["redirects"], bench.stats["commits"])
        await super().cycle_end()
        dut = self.dut
        ready = bool(dut.apb_pready_o.value)
        data = int(dut.apb_prdata_o.value)
        if self.own_apb:
            self.apb.sample(self.cycle, ready, data, bool(dut.apb_pslverr_o.value))
        self._registers(self.ports.last, drive, before, ready, data)
        self._next_drive()

    def _next_drive(self):
        following = self.cycle + 1
        drive = self.drive
        if self.hold_start and not self.bench.started:
            drive.redirect = None
        for injection in self.injections.pop(following, []):
            if getattr(drive, injection.port) is not None:
                raise CheckFailure(f"cycle {following}: testbench planned two {injection.port}s for one cycle")
            injection.payload = injection.make()
            setattr(drive, injection.port, injection.payload)
        for transfer in self.scheduled.pop(following, []):
            if not self.apb.idle:
                raise CheckFailure(f"testbench: APB busy when {transfer} is due in cycle {following}")
            self.apb.submit(transfer)
        if following in self.force_ready:
            drive.req_ready = True

    def in_reset(self, cycle):
        return self.release_at is None or cycle <= self.release_at + 1

    def _registers(self, sample, drive, before, ready, data):
        cycle = self.cycle
        if self.resetting:
            # The bench checks pready low in the cycle reset is asserted
            self.resetting = False
            self.apb.reset()
            self.shadow.reset()
            self.release_at = None
            self.start_cycle = None
            self.first_request_cycle = None
            return
        if self.in_reset(cycle) and ready:
            self.fail(cycle, "APB ready high while the block is in reset")
        elif not self.in_reset(cycle) and not ready:
            self.fail(cycle, "APB ready low out of reset")
        if self.bench.phase in (RESET, SWEEP) and sample.errors:
            self.fail(cycle, f"error event {sample.errors} while the redirect and commit ports are not ready")

        # Transfers that ended in this cycle
        write = None
        read_access = False
        for transfer in self.apb.completed[self.completed_seen :]:
            self._check_transfer(transfer)
            if transfer.write:
                write = transfer
            else:
                read_access = True
        self.completed_seen = len(self.apb.completed)
        current = self.apb.current
        if current is not None and not current.write and current.setup_cycle is not None:
            read_access |= current.setup_cycle < cycle
        if data and not read_access:
            self.fail(cycle, f"APB read data {data:#010x} outside the access phase of a read")

        # Read data is the state of the setup cycle
        if current is not None and current.setup_cycle == cycle:
            self.expected[id(current)] = self._expected_read(current.addr, cycle)

        # Events that the counters take in the next cycle
        bench = self.bench
        started, redirects, commits = before
        events = Counter()
        if sample.s3_valid:
            events[BLOCKS] += 1
        if bench.started and not started:
            events[redirect_counter(drive.redirect.kind)] += 1
            self.start_cycle = cycle
        elif bench.stats["redirects"] > redirects:
            events[redirect_counter(drive.redirect.kind)] += 1
        if bench.stats["commits"] > commits:
            events[COMMITS] += 1
        for kind, _ in sample.errors:
            events[ERROR_FIELDS[kind][2]] += 1
        if sample.req_valid and drive.req_ready and self.first_request_cycle is None:
            self.first_request_cycle = cycle

        if write is not None and events and not write.addr & 3:
            if write.addr == CTRL and (write.wdata ^ self.shadow.ctrl) & CTRL_FREEZE:
                self.cover["freeze_change_meets_event"] += 1
            if write.addr == CMD and write.wdata & CMD_CLEAR:
                self.cover["clear_meets_event"] += 1
        if write is not None and write.addr == ERR and write.wdata & ERR_BITS and sample.errors:
            self.cover["error_meets_clear"] += 1
        self.shadow.end_cycle(cycle, events, sample.errors, write, bench.started)

    def _expected_read(self, addr, cycle):
        """The shadow's value, and the bench's count for counters that the shadow cannot see."""
        data, error = self.shadow.read(addr, cycle)
        counter = decode_counter(addr)
        counts = getattr(self.bench, "counter_value", None)
        if counter is None or counter[1] or counts is None:
            return data, error
        name = COUNTER_NAMES[counter[0]]
        count = counts(name, cycle) & WORD_MASK
        if data is None:
            return count, error
        if count != data:
            self.fail(cycle, f"{name}: the bench counts {count}, the register shadow {data}")
        return data, error

    def _check_transfer(self, transfer):
        want = self.expected.pop(id(transfer), None)
        if want is None:
            self.fail(transfer.access_cycle, f"{transfer} ended without a setup phase seen")
            return
        want_data, want_error = want
        name = register_name(transfer.addr)
        kind = "write" if transfer.write else "read"
        self.checked[kind] += 1
        if transfer.slverr != want_error:
            self.fail(
                transfer.access_cycle,
                f"{kind} of {name}: pslverr {int(transfer.slverr)}, expected {int(want_error)}",
            )
        if transfer.write:
            return
        if want_data is not None and transfer.rdata != want_data:
            self.fail(
                transfer.access_cycle,
                f"read of {name} (setup in cycle {transfer.setup_cycle}): {transfer.rdata:#010x}, "
                f"expected {want_data:#010x}",
            )

    def fail(self, cycle, text):
        message = f"cycle {cycle}: {text}"
        self.failures.append(message)
        if len(self.failures) <= 20:
            self.log.error("%s", message)

    # Reset

    async def assert_reset(self):
        self.resetting = True
        await super().assert_reset()

    async def release(self):
        await super().release()
        self.release_at = self.cycle
        self.shadow.start_sweep(self.cycle + 2)

    # Transfers

    async def run_to(self, cycle):
        """Run until the given cycle has ended."""
        if self.cycle > cycle:
            raise CheckFailure(f"testbench: cycle {cycle} has passed (now {self.cycle})")
        while self.cycle < cycle:
            await self.run(1)

    async def complete(self, *transfers):
        """Run until every transfer has ended, and give the last one."""
        if not transfers:
            return None
        due = [
            cycle
            for cycle, items in self.scheduled.items()
            if any(item is transfer for item in items for transfer in transfers)
        ]
        deadline = max(due + [self.cycle]) + TRANSFER_LIMIT * len(transfers)
        while not all(transfer.done for transfer in transfers):
            if any(transfer.dropped for transfer in transfers):
                raise CheckFailure(f"cycle {self.cycle}: APB transfer dropped by reset")
            if self.cycle > deadline:
                pending = next(transfer for transfer in transfers if not transfer.done)
                raise CheckFailure(f"cycle {self.cycle}: {pending} did not complete")
            await self.run(1)
        return transfers[-1]

    async def read(self, addr):
        return await self.complete(self.apb.read(addr))

    async def write(self, addr, data):
        return await self.complete(self.apb.write(addr, data))

    def schedule(self, transfer, setup):
        """Start a transfer's setup phase in the given cycle."""
        if setup <= self.cycle:
            raise CheckFailure(f"testbench: cycle {setup} has passed (now {self.cycle})")
        if setup > self.cycle + 1:
            self.scheduled.setdefault(setup, []).append(transfer)
            return transfer

        # The next cycle's inputs are planned, and the requester starts it at the clock edge
        if not self.apb.idle:
            raise CheckFailure(f"testbench: APB busy when {transfer} is due in cycle {setup}")
        self.apb.submit(transfer)
        return transfer

    async def read_at(self, addr, setup):
        """A read whose setup phase is in the given cycle."""
        transfer = await self.complete(self.schedule(ApbTransfer(addr, False), setup))
        if transfer.setup_cycle != setup:
            raise CheckFailure(f"testbench: {transfer} set up in cycle {transfer.setup_cycle}, not {setup}")
        return transfer

    def write_at(self, addr, data, access):
        """A write whose access phase, where it takes effect, is in the given cycle."""
        return self.schedule(ApbTransfer(addr, True, data & WORD_MASK), access - 1)

    async def read_all(self):
        transfers = [self.apb.read(addr) for addr in MAPPED]
        await self.complete(*transfers)
        return transfers

    def inject(self, cycle, port, make):
        """Drive a redirect or commit in the given cycle, made at the end of the cycle before."""
        injection = Injection(port, make)
        if cycle <= self.cycle:
            raise CheckFailure(f"testbench: cycle {cycle} has passed (now {self.cycle})")
        if cycle > self.cycle + 1:
            self.injections.setdefault(cycle, []).append(injection)
            return injection

        # The inputs of the next cycle are planned already
        if getattr(self.drive, port) is not None:
            raise CheckFailure(f"cycle {cycle}: testbench planned two {port}s for one cycle")
        injection.payload = make()
        setattr(self.drive, port, injection.payload)
        return injection

    def expect(self, transfer, value, text):
        """A literal check on top of the shadow, for the values a test is about."""
        if transfer.rdata != value:
            self.fail(transfer.access_cycle, f"{text}: {transfer}, expected {value:#010x}")

    # Illegal transfers

    def live_indices(self, margin=1):
        bench = self.bench
        if not bench.started:
            return set()
        return {seq & FTQ_IDX_MASK for seq in range(bench.commit_seq, bench.bpu_seq + margin)}

    def illegal_redirect(self, rng):
        """A redirect of an entry that is not live in the next cycle."""
        bench = self.bench
        if bench.bpu_seq - bench.commit_seq >= FTQ_DEPTH - 1:
            choices = [bench.bpu_seq & FTQ_IDX_MASK]
        else:
            live = self.live_indices()
            choices = [idx for idx in range(FTQ_DEPTH) if idx not in live]
        return Redirect(
            idx=rng.choice(choices),
            offset=rng.randrange(16),
            kind=CfiKind(rng.randrange(len(CfiKind))),
            taken=bool(rng.getrandbits(1)),
            rvc=bool(rng.getrandbits(1)),
            target=rng.getrandbits(38),
            replay=bool(rng.getrandbits(1)),
            empty=bool(rng.getrandbits(1)),
        )

    def illegal_commit(self, rng):
        """A commit of an entry other than the oldest live one."""
        bench = self.bench
        oldest = bench.commit_seq & FTQ_IDX_MASK if bench.started and bench.commit_seq < bench.bpu_seq else None
        idx = rng.choice([idx for idx in range(FTQ_DEPTH) if idx != oldest])
        cfi = TakenCfi(True, rng.randrange(16), CfiKind.JUMP, False, rng.getrandbits(38))
        return Commit(idx, rng.getrandbits(16), cfi)

    # Quiet points and the end

    async def quiesce(self, limit=400):
        """Stop the backend and wait until no block moves and no event is due."""
        bench = self.bench
        bench.quiet = True
        still = 0
        for _ in range(limit):
            await self.run(1)
            sample = self.ports.last
            moving = sample.s0_fire or sample.s3_valid or sample.u2_valid or sample.u3_valid or bench.pipeline
            due = bench.expected_u2 or bench.expected_u3 or bench.scoreboard.pending_events()
            still = 0 if moving or due else still + 1
            if still >= 16:
                return
        raise CheckFailure(f"cycle {self.cycle}: the block did not come to rest in {limit} cycles")

    async def random_registers(self, rng, cycles, rate=0.3, writes=False):
        """Reads of every register, and with writes, FREEZE, CLEAR and ERR clears."""
        for _ in range(cycles):
            if self.apb.idle and rng.random() < rate:
                choice = rng.random()
                if writes and choice < 0.05:
                    junk = rng.getrandbits(32)
                    freeze = CTRL_FREEZE if rng.random() < 0.5 else 0
                    prefetch = CTRL_PF_EN if rng.random() < 0.5 else 0
                    self.apb.write(CTRL, (junk & ~CTRL_MASK) | CTRL_ENABLES | prefetch | freeze)
                elif writes and choice < 0.08:
                    self.apb.write(CMD, (rng.getrandbits(32) & ~CMD_FLUSH) | CMD_CLEAR)
                elif writes and choice < 0.12:
                    self.apb.write(ERR, rng.getrandbits(32))
                elif choice < 0.6:
                    n = rng.randrange(len(COUNTER_NAMES))
                    self.apb.read(counter_lo(n))
                    self.apb.read(counter_hi(rng.randrange(len(COUNTER_NAMES))))
                else:
                    self.apb.read(rng.choice((ID, CTRL, CMD, STATUS, ERR)))
            await self.run(1)
        await self.complete(*self.pending())

    def pending(self):
        transfers = list(self.apb.queue)
        if self.apb.current is not None:
            transfers.insert(0, self.apb.current)
        return transfers

    def finish_registers(self, cover=()):
        self.log.info(
            "register checks: %d reads, %d writes; cover %s",
            self.checked["read"],
            self.checked["write"],
            ", ".join(f"{name} {count}" for name, count in sorted(self.cover.items())) or "-",
        )
        missing = [name for name in cover if not self.cover[name]]
        if missing:
            self.failures.append(f"cover points not hit: {', '.join(missing)}")
        if self.failures:
            shown = "\n    ".join(self.failures[:20])
            raise CheckFailure(f"{len(self.failures)} register checks failed:\n    {shown}")


def make_harness(dut, knobs=None):
    bench, config = make_bench(dut, knobs)
    harness = RegisterHarness(dut, bench)
    return harness, config, random.Random(config["seed"])


def model_counts(bench):
    model = bench.scoreboard.model
    if not hasattr(model, "counters"):
        raise CheckFailure("the model gives no counters() to compare with")
    return model.counters()


# Tests


@cocotb.test()
async def register_reset(dut):
    """Reset value of every register, and STATUS through the sweep and the start."""
    harness, _, _ = make_harness(dut)
    harness.hold_start = True
    await harness.power_on()
    bench = harness.bench
    release = harness.release_at

    dut._log.info("reading every register from cycle %d, the first after reset", release + 2)
    await harness.run_to(release + 1)
    transfers = await harness.read_all()
    if transfers[0].setup_cycle != release + 2:
        harness.fail(transfers[0].setup_cycle, "first read not set up in the first cycle after reset")
    values = {transfer.addr: transfer for transfer in transfers}
    harness.expect(values[ID], ID_VALUE, "ID after reset")
    harness.expect(values[CTRL], CTRL_RESET, "CTRL after reset")
    harness.expect(values[STATUS], STATUS_BUSY, "STATUS during the sweep after reset")
    harness.expect(values[ERR], 0, "ERR after reset")
    for n in range(len(COUNTER_NAMES)):
        harness.expect(values[counter_lo(n)], 0, f"{COUNTER_NAMES[n]} after reset")

    dut._log.info("STATUS.BUSY at the end of the sweep, ready in cycle %d", bench.ready_cycle)
    ready = bench.ready_cycle
    last = await harness.read_at(STATUS, ready - 2)
    harness.expect(last, STATUS_BUSY, "STATUS two cycles before ready")
    first = await harness.read_at(STATUS, ready)
    harness.expect(first, 0, "STATUS in the first ready cycle")

    dut._log.info("STATUS.RUNNING around the start")
    start = ready + 12
    await harness.run_to(start - 3)
    before = harness.apb.read(STATUS)
    await harness.run(1)
    harness.hold_start = False
    await harness.run(1)
    during = harness.apb.read(STATUS)
    await harness.run(2)
    after = harness.apb.read(STATUS)
    await harness.complete(before, during, after)
    if harness.start_cycle != start:
        raise CheckFailure(f"start taken in cycle {harness.start_cycle}, planned for {start}")
    harness.expect(before, 0, "STATUS two cycles before the start")
    harness.expect(during, 0, "STATUS in the cycle of the start")
    harness.expect(after, STATUS_RUNNING, "STATUS two cycles after the start")

    dut._log.info("every register after the start")
    await harness.read_all()
    await harness.run(1500)
    await harness.read_all()
    await harness.drain()
    harness.finish()
    harness.finish_registers()


@cocotb.test()
async def register_access(dut):
    """Read-only, write-only, read-write and reserved bits of every register."""
    harness, config, rng = make_harness(dut)
    harness.hold_start = True
    await harness.power_on()
    await harness.run_to(harness.bench.ready_cycle)

    dut._log.info("writes to ID, STATUS and every counter are ignored without error")
    for addr in [ID, STATUS] + [addr for addr in MAPPED if addr >= COUNTER_BASE]:
        harness.apb.write(addr, WORD_MASK)
        harness.apb.read(addr)
    await harness.complete(*harness.pending())

    dut._log.info("CTRL keeps its seven fields, and its reserved bits read zero")
    patterns = [WORD_MASK, 0, 0x5A5A_5A5A, 0xA5A5_A5A5, CTRL_FREEZE, CTRL_ENABLES, CTRL_PF_EN, CTRL_RESET]
    patterns += [rng.getrandbits(32) for _ in range(8)] + [1 << bit for bit in range(32)]
    for data in patterns:
        harness.apb.write(CTRL, data)
        read = harness.apb.read(CTRL)
        await harness.complete(read)
        harness.expect(read, data & CTRL_MASK, f"CTRL after writing {data:#010x}")
    await harness.write(CTRL, CTRL_RESET)

    dut._log.info("CMD reads zero")
    for data in (0, WORD_MASK & ~(CMD_FLUSH | CMD_CLEAR)):
        harness.apb.write(CMD, data)
        read = harness.apb.read(CMD)
        await harness.complete(read)
        harness.expect(read, 0, "CMD")

    dut._log.info("ERR: sticky bits clear on 1, indices and reserved bits are read-only")
    idx = rng.randrange(FTQ_DEPTH)
    harness.inject(harness.cycle + 2, "commit", lambda: Commit(idx, 0, TakenCfi()))
    await harness.run(3)
    read = await harness.read(ERR)
    harness.expect(read, ERR_COMMIT | idx << ERR_COMMIT_SHIFT, "ERR after a dropped commit")
    for data in (WORD_MASK & ~ERR_BITS, ERR_REDIRECT, ERR_FILL, 0):
        harness.apb.write(ERR, data)
        read = harness.apb.read(ERR)
        await harness.complete(read)
        harness.expect(read, ERR_COMMIT | idx << ERR_COMMIT_SHIFT, f"ERR after writing {data:#010x}")
    harness.apb.write(ERR, ERR_COMMIT)
    read = harness.apb.read(ERR)
    await harness.complete(read)
    harness.expect(read, idx << ERR_COMMIT_SHIFT, "ERR after clearing COMMIT")

    dut._log.info("CMD.CLEAR zeroes the error counters")
    read = await harness.read(counter_lo(COMMIT_ERRORS))
    harness.expect(read, 1, "COMMIT_ERRORS")
    harness.apb.write(CMD, CMD_CLEAR)
    read = harness.apb.read(counter_lo(COMMIT_ERRORS))
    await harness.complete(read)
    harness.expect(read, 0, "COMMIT_ERRORS after CLEAR")

    dut._log.info("traffic with register reads")
    harness.hold_start = False
    await harness.random_registers(rng, 3000)
    await harness.drain()
    harness.finish()
    harness.finish_registers()


@cocotb.test()
async def register_decode(dut):
    """Every address of the 12-bit space: unmapped and unaligned ones fail and change nothing."""
    harness, _, rng = make_harness(dut)
    harness.hold_start = True
    await harness.power_on()
    await harness.run_to(harness.bench.ready_cycle)

    # Make ERR and COMMIT_ERRORS nonzero, so that a write that leaks is seen
    harness.inject(harness.cycle + 2, "commit", lambda: Commit(rng.randrange(FTQ_DEPTH), 0, TakenCfi()))
    await harness.run(3)

    dut._log.info("reading all %d addresses", ADDRESS_SPACE)
    refused = 0
    for base in range(0, ADDRESS_SPACE, 256):
        transfers = [harness.apb.read(addr) for addr in range(base, base + 256)]
        await harness.complete(*transfers)
        refused += sum(transfer.slverr for transfer in transfers)
    dut._log.info("%d reads refused, %d expected", refused, ADDRESS_SPACE - len(MAPPED))

    dut._log.info("writing all ones to every unmapped or unaligned address")
    targets = [addr for addr in range(ADDRESS_SPACE) if addr & 3 or addr not in REGISTER_NAMES]
    for start in range(0, len(targets), 256):
        transfers = [harness.apb.write(addr, WORD_MASK) for addr in targets[start : start + 256]]
        transfers += [harness.apb.read(addr) for addr in (CTRL, STATUS, ERR, counter_lo(COMMIT_ERRORS))]
        await harness.complete(*transfers)
    dut._log.info("the last counter address is %#05x and the word after it is unmapped", LAST_ADDRESS)
    edges = [harness.apb.read(addr) for addr in (LAST_ADDRESS - 4, LAST_ADDRESS, LAST_ADDRESS + 4)]
    await harness.complete(*edges)
    if [transfer.slverr for transfer in edges] != [False, False, True]:
        harness.fail(edges[-1].access_cycle, f"pslverr around the last counter: {[str(t) for t in edges]}")

    transfers = await harness.read_all()
    values = {transfer.addr: transfer for transfer in transfers}
    harness.expect(values[CTRL], CTRL_RESET, "CTRL after the refused writes")
    harness.expect(values[STATUS], 0, "STATUS after the refused writes")
    harness.expect(values[counter_lo(COMMIT_ERRORS)], 1, "COMMIT_ERRORS after the refused writes")
    harness.finish_registers()


async def error_steps(harness, rng, port, make):
    """Capture, clear and an error that meets its clearing write, on one port."""
    kind = ErrKind.REDIRECT_IDX if port == "redirect" else ErrKind.COMMIT_IDX
    bit, shift, _ = ERROR_FIELDS[kind]
    log = harness.log

    def field(transfer):
        return (transfer.rdata & bit, (transfer.rdata >> shift) & ERR_IDX_MASK)

    def error(cycle):
        return harness.inject(cycle, port, lambda: make(rng))

    async def clear_then(offset):
        """Clearing write in cycle A, an error in cycle A + offset, then ERR."""
        access = harness.cycle + 4
        clear = harness.write_at(ERR, bit, access)
        injected = error(access + offset)
        await harness.complete(clear)
        await harness.run_to(access + offset + 1)
        return injected.payload.idx, await harness.read(ERR)

    log.info("%s error: the bit is not yet set in the cycle of the error", port)
    await harness.write(ERR, bit)
    cycle = harness.cycle + 3
    injected = error(cycle)
    read = await harness.read_at(ERR, cycle)
    if field(read)[0]:
        harness.fail(cycle, f"{port} error bit set in the cycle of the error: {read}")
    read = await harness.read(ERR)
    first = injected.payload.idx
    if field(read) != (bit, first):
        harness.fail(cycle, f"{port} error not captured: {read}, index {first} expected")

    log.info("%s error: the bit is set in the cycle after the error", port)
    await harness.write(ERR, bit)
    cycle = harness.cycle + 3
    injected = error(cycle)
    read = await harness.read_at(ERR, cycle + 1)
    first = injected.payload.idx
    if field(read) != (bit, first):
        harness.fail(cycle, f"{port} error bit not set in the cycle after the error: {read}, index {first}")

    log.info("%s error: a second error keeps the first index", port)
    cycle = harness.cycle + 2
    error(cycle)
    read = await harness.read_at(ERR, cycle + 1)
    if field(read) != (bit, first):
        harness.fail(cycle, f"second {port} error changed the index: {read}, index {first} expected")

    log.info("%s error in the cycle of the clearing write, bit set before", port)
    newer, read = await clear_then(0)
    if field(read) != (bit, newer):
        harness.fail(read.setup_cycle, f"{port} error in the cycle of its clearing write lost: {read}, index {newer}")

    log.info("%s error in the cycle of the clearing write, bit clear before", port)
    await harness.write(ERR, bit)
    newest, read = await clear_then(0)
    if field(read) != (bit, newest):
        harness.fail(read.setup_cycle, f"{port} error in the cycle of its clearing write lost: {read}, index {newest}")

    log.info("%s error in the cycle before the clearing write, bit clear before", port)
    await harness.write(ERR, bit)
    early, read = await clear_then(-1)
    if field(read) != (0, early):
        harness.fail(read.setup_cycle, f"{port} error before its clearing write: {read}, clear with index {early}")

    log.info("%s error in the cycle after the clearing write", port)
    late, read = await clear_then(1)
    if field(read) != (bit, late):
        harness.fail(read.setup_cycle, f"{port} error after its clearing write: {read}, index {late} expected")


@cocotb.test()
async def error_capture(dut):
    """ERR capture and clear, on both ports, against exact error cycles."""
    harness, config, rng = make_harness(dut)
    harness.hold_start = True
    await harness.power_on()
    await harness.run_to(harness.bench.ready_cycle + 2)

    dut._log.info("commit errors before the start")
    await error_steps(harness, rng, "commit", harness.illegal_commit)
    for _ in range(300):
        if rng.random() < 0.1:
            harness.inject(harness.cycle + 1, "commit", lambda: harness.illegal_commit(rng))
        if harness.apb.idle and rng.random() < 0.4:
            if rng.random() < 0.3:
                harness.apb.write(ERR, rng.getrandbits(32))
            else:
                harness.apb.read(rng.choice((ERR, counter_lo(COMMIT_ERRORS))))
        await harness.run(1)

    dut._log.info("start, then redirect and commit errors with the backend held")
    harness.hold_start = False
    await harness.run(config["cycles"] // 2)
    harness.bench.quiet = True
    await harness.run(4)
    await error_steps(harness, rng, "redirect", harness.illegal_redirect)
    await error_steps(harness, rng, "commit", harness.illegal_commit)

    dut._log.info("both errors in one cycle, in and before the cycle of a write that clears both")
    for offset in (0, -1):
        await harness.write(ERR, ERR_BITS)
        access = harness.cycle + 4
        clear = harness.write_at(ERR, ERR_BITS, access)
        redirect = harness.inject(access + offset, "redirect", lambda: harness.illegal_redirect(rng))
        commit = harness.inject(access + offset, "commit", lambda: harness.illegal_commit(rng))
        await harness.complete(clear)
        read = await harness.read(ERR)
        want = redirect.payload.idx << ERR_REDIRECT_SHIFT | commit.payload.idx << ERR_COMMIT_SHIFT
        want |= ERR_REDIRECT | ERR_COMMIT if offset == 0 else 0
        harness.expect(read, want, f"ERR after both errors {-offset} cycles before the clearing write")
    harness.bench.quiet = False

    dut._log.info("random errors, clears and reads under traffic")
    for _ in range(config["cycles"] // 2):
        if rng.random() < 0.03 and harness.drive.redirect is None:
            harness.inject(harness.cycle + 1, "redirect", lambda: harness.illegal_redirect(rng))
        if rng.random() < 0.02 and harness.drive.commit is None:
            harness.inject(harness.cycle + 1, "commit", lambda: harness.illegal_commit(rng))
        if harness.apb.idle and rng.random() < 0.3:
            if rng.random() < 0.3:
                harness.apb.write(ERR, rng.getrandbits(32))
            else:
                harness.apb.read(rng.choice((ERR, counter_lo(REDIRECT_ERRORS), counter_lo(COMMIT_ERRORS))))
        await harness.run(1)
    await harness.complete(*harness.pending())
    await harness.drain()
    harness.finish()
    harness.finish_registers(cover=("error_meets_clear",))


@cocotb.test()
async def counter_control(dut):
    """FREEZE, CLEAR and counter pairs read while the counters run."""
    harness, config, rng = make_harness(dut)
    await harness.power_on()
    await harness.run(600)
    dut._log.info("register traffic with FREEZE and CLEAR for %d cycles", config["cycles"])
    await harness.random_registers(rng, config["cycles"], rate=0.5, writes=True)
    await harness.write(CTRL, CTRL_RESET)
    await harness.drain()
    harness.finish()
    harness.finish_registers(cover=("freeze_change_meets_event", "clear_meets_event"))


@cocotb.test()
async def counters_model(dut):
    """Every counter against the model after traffic with dropped transfers."""
    knobs = Knobs(illegal_redirect_rate=0.01, illegal_commit_rate=0.01, same_entry_rate=0.02)
    harness, config, rng = make_harness(dut, knobs)
    harness.bench.start_with_commit = True
    await harness.power_on()
    await harness.random_registers(rng, config["cycles"], rate=0.2)

    dut._log.info("comparing every counter with the model at rest")
    await harness.quiesce()
    transfers = []
    for n in range(len(COUNTER_NAMES)):
        transfers += [harness.apb.read(counter_lo(n)), harness.apb.read(counter_hi(n))]
    await harness.complete(*transfers)
    bench = harness.bench
    model = model_counts(bench)
    model.update({name: count & COUNTER_MASK for name, count in getattr(bench, "memory_totals", {}).items()})
    held = bench.counters() if hasattr(bench, "counters") else {}
    for n, name in enumerate(COUNTER_NAMES):
        low, high = transfers[2 * n], transfers[2 * n + 1]
        seen = high.rdata << 32 | low.rdata
        dut._log.info("%-17s design %8d  model %8s  bench %8s", name, seen, model.get(name), held.get(name, "-"))
        if model.get(name) != seen:
            harness.fail(low.access_cycle, f"{name}: counter {seen}, model {model.get(name)}")
        if name in held and held[name] != seen:
            harness.fail(low.access_cycle, f"{name}: counter {seen}, bench {held[name]}")
    idle = [name for name in os.environ.get("TOP_COUNTED", "").split(",") if name and not model.get(name)]
    if idle:
        harness.fail(harness.cycle, f"counters that the stream must reach stayed at zero: {', '.join(idle)}")
    harness.bench.quiet = False
    await harness.drain()
    harness.finish(("illegal_redirect", "illegal_commit"))
    harness.finish_registers()


@cocotb.test()
async def flush_status(dut):
    """STATUS.BUSY through table flushes under traffic, and FLUSH ignored while busy."""
    harness, config, rng = make_harness(dut)
    await harness.power_on()
    await harness.run(config["cycles"] // 2)
    for _ in range(3):
        access = harness.cycle + 6
        await harness.complete(harness.write_at(CMD, CMD_FLUSH, access))
        sweep = access + 2
        end = sweep + SWEEP_CYCLES
        if harness.shadow.sweep != (sweep, end):
            raise CheckFailure(f"testbench: flush written in cycle {access} not applied to the shadow")
        dut._log.info("flush written in cycle %d, sweep from cycle %d to %d", access, sweep, end - 1)

        # Edges of BUSY on either parity, and a second flush while busy
        parity = rng.randrange(2)
        for setup in (sweep - 1 + parity, sweep + 1 + parity):
            await harness.read_at(STATUS, setup)
        await harness.write(CMD, CMD_FLUSH)
        await harness.random_registers(rng, rng.randint(50, 300))
        for setup in (end - 2 + parity, end + parity):
            await harness.read_at(STATUS, setup)
        await harness.random_registers(rng, config["cycles"] // 6)
    await harness.drain()
    harness.finish()
    harness.finish_registers()
