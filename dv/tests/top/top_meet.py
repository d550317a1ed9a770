# Requests that meet on one entry, row or port

import random

import cocotb

from model import CMD_ADDR, CMD_FLUSH, FTQ_DEPTH, SWEEP_ROWS, CfiKind, bim_row, btb_set
from model.itp import ItpWrite
from model.ras import Position
from top_backend import FIXED, GOOD, Knobs
from top_bench import CheckFailure
from top_cases import Harness, make_bench, required
from top_scoreboard import Scoreboard

# Rows that a sweep writes first or last, whichever way it runs
EDGE_ROWS = (0, SWEEP_ROWS - 1)

# Cycles to wait for a transfer to time a flush against
ARM_LIMIT = 4000


class MeetHarness(Harness):
    """The usual cycle loop, which also counts the requests that meet in one cycle.

    The bench checks every meeting as usual. The harness counts them, and
    can move a planned redirect or commit, or add one, so that it meets a
    table flush, a commit or the restore of a redirect.
    """

    def __init__(self, dut, bench):
        super().__init__(dut, bench)
        self.sample = None
        self.redirect_cycles = []
        self.commits = []
        self.last_commit = None
        self.armed = None
        self.pair_rate = 0.0
        self.follow_rate = 0.0
        self.restore_cycle = None
        self.last_result = None
        self._wrap_sample()
        self._wrap_commit()
        self._wrap_model()

    def _wrap_sample(self):
        sample = self.ports.sample

        def kept():
            self.sample = sample()
            return self.sample

        self.ports.sample = kept

    def _wrap_commit(self):
        """Notes the rows each commit writes, in its u2 cycle."""
        scoreboard = self.bench.scoreboard
        commit_entry = scoreboard.commit
        cover = self.bench.cover

        def noted(cycle, commit, train=True):
            commit_entry(cycle, commit, train)
            writes = scoreboard.pending[-1][1] if scoreboard.pending else []
            rows = {}
            for write in writes:
                for row in Scoreboard._rows(write):
                    rows[row] = write
            self.commits.append((cycle, train, rows))

            # ITP rows that the commit allocated, which are never its provider's
            provider = self.last_result.meta.itp.provider if self.last_result and self.last_result.meta.itp else 0
            allocated = {
                row
                for row, write in rows.items()
                if isinstance(write, ItpWrite) and write.table + 1 != provider
            }

            # Two commits of one row in consecutive cycles, and of one counter in it
            last = self.last_commit
            if last is not None and last[0] == cycle - 1:
                for row in rows.keys() & last[1].keys():
                    table = row[0].rstrip("0123456789")
                    cover[f"consecutive_commits_{table}_row"] += 1
                    if table == "bim" and any(
                        now is not None and before is not None
                        for now, before in zip(rows[row].counters, last[1][row].counters)
                    ):
                        cover["consecutive_commits_bim_counter"] += 1
                    if row in last[2]:
                        cover["consecutive_commits_itp_alloc_row"] += 1
            self.last_commit = (cycle, rows, allocated)

        scoreboard.commit = noted

    def _wrap_model(self):
        """Notes a commit whose u2 meets the restore of a redirect taken the cycle before."""
        model = self.bench.scoreboard.model
        restore = model.restore
        commit_entry = model.commit_entry
        cover = self.bench.cover

        def restored(item):
            restore(item)
            self.restore_cycle = self.cycle

        def committed(commit, train=True):
            meets = self.restore_cycle == self.cycle
            if meets and self._stack_names(model.ras, commit.idx):
                cover["ras_restore_meets_commit"] += 1
            result = commit_entry(commit, train)
            self.last_result = result
            if meets and result.events["loop_alloc"]:
                cover["loop_alloc_meets_restore"] += 1
            return result

        model.restore = restored
        model.commit_entry = committed

    @staticmethod
    def _stack_names(ras, idx):
        """The restored speculative stack reaches the slot of entry idx."""
        named = Position.queue(idx % FTQ_DEPTH)
        position = ras.top.position
        for _ in range(ras.top.count):
            if position == named:
                return True
            if position.queued and position.value not in ras.slots:
                return False
            position = ras.below(position)
        return False

    async def cycle_end(self):
        bench = self.bench
        drive = self.drive
        cycle = self.cycle
        start_bpu = bench.bpu_seq
        start_commit = bench.commit_seq
        redirects = bench.stats["redirects"]
        commits = bench.stats["commits"]
        flush = bench.expected_flush.get(cycle)
        overriding = self._would_override(bench._block_at(cycle - 2))
        await super().cycle_end()

        s = self.sample
        cover = bench.cover
        took_redirect = bench.stats["redirects"] > redirects
        took_commit = bench.stats["commits"] > commits
        if took_redirect:
            self.redirect_cycles.append(cycle)
            if overriding:
                cover["redirect_meets_override"] += 1
            seq = next(
                (seq for seq in range(start_commit, start_bpu) if seq % FTQ_DEPTH == drive.redirect.idx),
                None,
            )
            voids = bench.bpu_seq == seq
            if took_commit and start_bpu - start_commit == FTQ_DEPTH and seq == start_bpu - 1 and not voids:
                cover["last_entry_redirect_meets_commit"] += 1
        if s.flush_valid and s.req_valid and drive.req_ready and flush is not None:
            cover[f"request_meets_{flush[0]}_flush"] += 1
        if self.armed is not None:
            self._time_flush()
        if self.pair_rate:
            self._pair_last_entry()
        if self.follow_rate:
            self._follow_commit()

    def _follow_commit(self):
        """Plan a redirect for the cycle after the commit of a mispredicted branch.

        Its restore then meets the commit's u2, where a loop entry may be allocated.
        """
        bench = self.bench
        entry = bench.planned_commit
        backend = bench.backend
        if entry is None or entry.plans or self.rng.random() >= self.follow_rate:
            return
        last = backend.path[entry.end_position - 1]
        if entry.state != FIXED or last.kind != CfiKind.COND:
            return
        due = self.cycle + 2
        younger = [
            other
            for other in backend.entries[1:]
            if other.state in (GOOD, FIXED)
            and not other.plans
            and other.first_cycle + 4 <= due
            and other.last_redirect < due - 1
        ]
        if younger:
            backend._plan_confirm(self.rng.choice(younger), due)
            bench.cover["redirect_follows_commit"] += 1

    def _pair_last_entry(self):
        """Add the oldest entry's commit to a planned redirect of the block in the last entry."""
        bench = self.bench
        drive = self.drive
        if bench.planned_redirect is None or drive.commit is not None:
            return
        entry, plan = bench.planned_redirect
        if bench.bpu_seq - bench.commit_seq != FTQ_DEPTH or entry.seq != bench.bpu_seq - 1 or plan.voids:
            return
        oldest = bench.backend.entries[0]
        if oldest is entry or oldest.state not in (GOOD, FIXED) or self.cycle + 1 < oldest.commit_at:
            return
        if self.rng.random() < self.pair_rate:
            drive.commit = bench.backend.commit_payload(oldest)
            bench.planned_commit = oldest

    @staticmethod
    def _would_override(block):
        """The block in s2 was sent with a guess that its final prediction differs from."""
        if block is None or block.lookup is None or block.guess is None:
            return False
        guess = block.guess
        final = block.lookup.final.pred
        return (guess.end_offset, guess.taken, guess.next_pc) != (final.end_offset, final.taken, final.next_pc)

    # Table flush timed against the next redirect or commit

    def arm(self, port, delay, edge_rows=False):
        """Write CMD.FLUSH when a transfer is planned, and move the transfer by delay cycles.

        The write is set up in the next cycle and has its access phase in the
        one after, so its sweep starts four cycles from now. A redirect or a
        commit planned for the next cycle is held back to come delay cycles
        later.
        """
        self.armed = (port, delay, edge_rows)

    def _time_flush(self):
        bench = self.bench
        port, delay, edge_rows = self.armed
        if not bench.started or bench.sweeping or bench.flush_due or not bench.apb.idle or self.sample.sweep_busy:
            return
        drive = self.drive
        backend = bench.backend
        following = self.cycle + 1
        if port == "redirect":
            if bench.planned_redirect is None:
                return
            if delay:
                drive.redirect = None
                backend.redirect_hold_until = following + delay
        else:
            entry = bench.planned_commit
            if entry is None:
                return
            commit = drive.commit
            if not (commit.cond_mask or commit.taken_cfi.valid):
                return
            start = entry.request.start_pc
            if edge_rows and bim_row(start) not in EDGE_ROWS and btb_set(start) not in EDGE_ROWS:
                return
            if delay:
                drive.commit = None
                backend.commit_hold_until = following + delay
        bench.apb.write(CMD_ADDR, CMD_FLUSH)
        self.armed = None
        self.log.info(
            "cycle %d: table flush written for a sweep from cycle %d, %s in cycle %d",
            self.cycle,
            self.cycle + 4,
            port,
            following + delay,
        )

    def count_flush_edges(self):
        """Redirects and commits at the first cycles of each sweep."""
        cover = self.bench.cover
        starts = self.bench.sweep_starts
        for start in starts:
            for cycle in self.redirect_cycles:
                offset = cycle - start
                if offset in (-2, -1, 0, 1):
                    name = {-2: "two_before", -1: "before", 0: "at", 1: "after"}[offset]
                    cover[f"flush_redirect_{name}_sweep"] += 1
            for u2_cycle, train, rows in self.commits:
                if u2_cycle == start - 1 and train and rows:
                    cover["flush_u3_meets_sweep"] += 1
                    if any(row[0] in ("bim", "btb") and row[1] in EDGE_ROWS for row in rows):
                        cover["flush_u3_meets_sweep_edge_row"] += 1
                if u2_cycle == start and not train:
                    cover["flush_u2_at_sweep"] += 1


MEET_COVER = (
    "redirect_meets_override",
    "request_meets_override_flush",
    "consecutive_commits_bim_row",
    "consecutive_commits_bim_counter",
    "consecutive_commits_tage_row",
    "commit_and_redirect",
    "redirect_back_to_back",
    "ras_restore_meets_commit",
    "loop_alloc_meets_restore",
)


@cocotb.test()
async def meetings(dut):
    """Redirects on overrides, requests in flush cycles, commits of one row in
    consecutive cycles and commits that meet the restore of a redirect."""
    knobs = Knobs(replay_rate=0.02, back_to_back_rate=0.3, redirect_tight_rate=0.5)
    bench, config = make_bench(dut, knobs)
    harness = MeetHarness(dut, bench)
    harness.follow_rate = 0.5
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.finish(required(*MEET_COVER))


@cocotb.test()
async def itp_rows(dut):
    """Commits of one ITP row in consecutive cycles, and blocks after a redirect that read a row a commit writes."""
    knobs = Knobs(replay_rate=0.01, back_to_back_rate=0.2, redirect_tight_rate=0.6, commit_delay=(0, 3))
    bench, config = make_bench(dut, knobs)
    harness = MeetHarness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.finish(
        required(
            "consecutive_commits_itp_row",
            "consecutive_commits_itp_alloc_row",
            "itp_read_meets_write",
            "redirect_meets_commit_itp_row",
        )
    )


@cocotb.test()
async def last_entry(dut):
    """A redirect of the block that took the last entry, in the cycle of a commit."""
    knobs = Knobs(
        ready_rate=1.0,
        ready_stall_rate=0.0,
        commit_stall_rate=0.03,
        commit_stall_cycles=(80, 200),
        replay_rate=0.02,
        redirect_delay=(0, 30),
        chase_full_rate=1.0,
        back_to_back_rate=0.0,
    )
    bench, config = make_bench(dut, knobs)
    harness = MeetHarness(dut, bench)
    harness.pair_rate = 0.5
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.finish(required("last_entry_redirect_meets_commit", "redirect_waits_for_commit"))


# Flush timings: transfer, cycles it is moved, edge rows only
FLUSH_TIMINGS = (
    ("commit", 0, True),
    ("redirect", 2, False),
    ("commit", 1, False),
    ("redirect", 3, False),
    ("redirect", 1, False),
    ("commit", 0, False),
    ("redirect", 4, False),
)

FLUSH_EDGE_COVER = (
    "flush_redirect_two_before_sweep",
    "flush_redirect_before_sweep",
    "flush_redirect_at_sweep",
    "flush_redirect_after_sweep",
    "flush_u3_meets_sweep",
    "flush_u3_meets_sweep_edge_row",
    "flush_u2_at_sweep",
    "flush_in_reset_sweep",
    "flush_last_busy_cycle",
    "flush_first_idle_cycle",
    "flush_meets_start",
)


async def flush_at(harness, access, name):
    """Write CMD.FLUSH with its access phase in the given cycle."""
    await harness.run_until(lambda: harness.cycle >= access - 2, ARM_LIMIT, f"cycle {access - 2}")
    if harness.cycle != access - 2 or not harness.apb.idle:
        raise CheckFailure(f"cycle {harness.cycle}: testbench cannot set up a flush for cycle {access}")
    transfer = harness.apb.write(CMD_ADDR, CMD_FLUSH)
    await harness.run(2)
    if transfer.access_cycle != access or transfer.slverr:
        raise CheckFailure(f"{transfer}, expected in cycle {access} without error")
    harness.bench.cover[name] += 1
    harness.log.info("cycle %d: %s (%s)", harness.cycle, transfer, name.replace("_", " "))


async def sweep_edges(harness, first_idle):
    """A flush in the last busy cycle of the running sweep, or in the first cycle after it."""
    bench = harness.bench
    await harness.run_until(lambda: bench.sweeping, ARM_LIMIT, "table flush sweep")
    end = bench.sweep_end
    if first_idle:
        await flush_at(harness, end, "flush_first_idle_cycle")
    else:
        await flush_at(harness, end - 1, "flush_last_busy_cycle")


@cocotb.test()
async def flush_edges(dut):
    """Table flushes whose sweep starts next to a redirect, a commit, another sweep or the start."""
    knobs = Knobs(replay_rate=0.01, back_to_back_rate=0.0, commit_stall_rate=0.0, commit_delay=(0, 2))
    bench, config = make_bench(dut, knobs)
    harness = MeetHarness(dut, bench)
    await harness.power_on()
    rng = random.Random(f"{config['seed']}:flush_edges")

    # Flushes during the initialization sweep are ignored, up to its last cycle
    await flush_at(harness, harness.cycle + 2 + rng.randint(0, 200), "flush_in_reset_sweep")
    await flush_at(harness, bench.ready_cycle - 1, "flush_in_reset_sweep")
    await harness.run(config["cycles"] // 4)

    # Flushes timed against redirects, commits and the end of their own sweep
    for repeat in range(2):
        for step, (port, delay, edge_rows) in enumerate(FLUSH_TIMINGS):
            harness.arm(port, delay, edge_rows)
            await harness.run_until(lambda: harness.armed is None, ARM_LIMIT, f"{port} to time a flush against")
            if step == repeat:
                await sweep_edges(harness, first_idle=repeat == 1)
            await harness.run_until(lambda: not bench.sweeping, 2 * SWEEP_ROWS, "end of the sweep")
            await harness.run(rng.randint(40, 300))

    # A flush in the first ready cycle after reset meets the start
    harness.count_flush_edges()
    await harness.assert_reset()
    await harness.run(rng.randint(0, 3))
    await harness.release()
    await flush_at(harness, bench.ready_cycle, "flush_meets_start")
    await harness.run(max(SWEEP_ROWS + 600, config["cycles"] - harness.cycle))
    await harness.drain()
    harness.finish(required(*FLUSH_EDGE_COVER))
