"""Cycle-by-cycle testbench of dbp_ftq against the reference."""

import os
import random
from collections import Counter

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from ftq_agents import BackendAgent, FetchAgent, Fetched, PredictorAgent
from ftq_model import CycleInputs, FtqModel
from ftq_types import (
    BLOCK_PRED,
    COMMIT,
    DEPTH,
    IDX_MASK,
    ERR_PORTS,
    FETCH_REQ,
    KIND_NAMES,
    MetaLayout,
    PRED_S1,
    PRED_S2,
    REDIRECT,
    RESTART,
    check_port_widths,
    check_widths,
    idx_distance,
    unpack_errors,
)

CLOCK_NS = 10
SWEEP_CYCLES = 512
PROGRESS_CYCLES = 5000


class Mismatch(AssertionError):
    pass


def invalid_word(rng, struct):
    """A payload with its valid bit low and random other fields."""
    return rng.getrandbits(struct.width - 1)


class Outputs:
    def __init__(self, dut, layout):
        self.req_valid = int(dut.bpu_ifu_req_valid_o.value)
        self.req = dut.bpu_ifu_req_o.value.to_unsigned()
        self.flush_valid = int(dut.bpu_ifu_flush_valid_o.value)
        self.flush_idx = dut.bpu_ifu_flush_idx_o.value.to_unsigned()
        self.redirect_ready = int(dut.bpu_exu_redirect_ready_o.value)
        self.commit_ready = int(dut.bpu_rob_commit_ready_o.value)
        self.restart = RESTART.unpack(dut.ftq_pred_restart_o.value.to_unsigned())
        self.room = int(dut.ftq_pred_room_o.value)
        self.room_last = int(dut.ftq_pred_room_last_o.value)
        self.bpu_idx = dut.ftq_pred_idx_o.value.to_unsigned()
        self.u1 = layout.update.unpack(dut.ftq_upd_u1_o.value.to_unsigned())
        self.u2_valid = int(dut.ftq_upd_u2_valid_o.value)
        self.u2_idx = dut.ftq_upd_u2_idx_o.value.to_unsigned()
        self.u3_valid = int(dut.ftq_upd_u3_valid_o.value)
        self.u3_idx = dut.ftq_upd_u3_idx_o.value.to_unsigned()
        self.err = unpack_errors(dut.ftq_err_o.value.to_unsigned())


def override_change(entry, final_word):
    """Name the fields in which an override's final block differs from the entry."""
    final = BLOCK_PRED.unpack(final_word)
    changed = [
        name
        for name in ("next_pc", "end_offset", "taken", "kind", "rvc")
        if getattr(entry, name) != final[name]
    ]
    if not changed:
        return "hist_only"
    if set(changed) <= {"kind", "rvc"}:
        return "kind_rvc_only"
    return "fields"


def describe_request(word):
    if word is None:
        return "none"
    request = FETCH_REQ.unpack(word)
    return (
        f"idx {request['idx']} start {request['start_pc']:#x} end {request['end_offset']} "
        f"taken {request['taken']} kind {KIND_NAMES[request['kind']]} rvc {request['rvc']} "
        f"next {request['next_pc']:#x}"
    )


class FtqBench:
    def __init__(self, dut, name, seed, **knobs):
        check_widths()
        self.dut = dut
        self.name = name
        self.seed = seed
        self.log = dut._log
        self.rng = random.Random(seed)
        self.noise = random.Random(seed ^ 0x5EED)
        # Own streams for the scan's loads and the block kinds, so the other stimulus stays as it was
        self.scan_noise = random.Random(seed ^ 0x5CA7)
        self.kind_rng = random.Random(seed ^ 0xC1F0)
        self.layout = MetaLayout.from_port_widths(
            len(dut.ftq_upd_u1_o), len(dut.pred_ftq_s3_i)
        )
        check_port_widths(dut)
        self.model = FtqModel()
        self.pred = PredictorAgent(
            self.rng,
            self.kind_rng,
            self.layout,
            p_override=knobs.get("p_override", 0.15),
            p_taken=knobs.get("p_taken", 0.5),
            p_bubble=knobs.get("p_bubble", 0.0),
        )
        self.fetch = FetchAgent(
            self.rng,
            p_ready=knobs.get("p_ready", 1.0),
            p_stall=knobs.get("p_fetch_stall", 0.0),
        )
        self.backend = BackendAgent(
            self.rng,
            self.fetch,
            p_commit=knobs.get("p_commit", 0.7),
            p_redirect=knobs.get("p_redirect", 0.05),
            p_illegal_commit=knobs.get("p_illegal_commit", 0.0),
            p_illegal_redirect=knobs.get("p_illegal_redirect", 0.0),
            p_commit_stall=knobs.get("p_commit_stall", 0.0),
            p_youngest=knobs.get("p_youngest", 0.2),
        )
        self.cycle = 0
        self.rst_n = 0
        self.sweep_left = 0
        self.inject_commit = None
        self.inject_redirect = None
        self.hold_redirect = None
        self.hold_commit = None
        self.stats = Counter()
        self.history = []
        self.u1_seen = []
        self.trace = os.environ.get("FTQ_TRACE") == "1"
        self.last = None
        self.next_progress = PROGRESS_CYCLES

    # Clock and reset
    async def start(self, sweep=SWEEP_CYCLES):
        self.log.info("%s: seed %d, clock %d ns", self.name, self.seed, CLOCK_NS)
        self.log.info(
            "%s: training meta of %d bits", self.name, self.layout.meta_width
        )
        self.drive_idle()
        self.dut.rst_ni.value = 1
        self.dut.sweep_init_i.value = 1
        self.dut.reg_ftq_flush_i.value = 0
        Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)

        # Give reset an edge to act on before the first clock edge, because the flops start random
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 0
        await self.reset(cycles=3, sweep=sweep)

    async def reset(self, cycles=3, sweep=SWEEP_CYCLES):
        self.log.info("%s: cycle %d, reset asserted for %d cycles", self.name, self.cycle, cycles)
        self.rst_n = 0
        self.sweep_left = sweep
        await self.run(cycles)
        self.rst_n = 1
        self.log.info("%s: cycle %d, reset released, sweep of %d cycles", self.name, self.cycle, sweep)

    def sweep_busy(self):
        return self.rst_n == 0 or self.sweep_left > 0

    def drive_idle(self):
        dut = self.dut
        dut.ifu_bpu_req_ready_i.value = 0
        dut.exu_bpu_redirect_valid_i.value = 0
        dut.exu_bpu_redirect_i.value = 0
        dut.rob_bpu_commit_valid_i.value = 0
        dut.rob_bpu_commit_i.value = 0
        dut.pred_ftq_s0_fire_i.value = 0
        dut.pred_ftq_s1_i.value = 0
        dut.pred_ftq_s2_i.value = 0
        dut.pred_ftq_s3_i.value = 0
        dut.pf_ftq_rd_idx_i.value = 0
        dut.pf_ftq_scan_load_i.value = 0

    # Stimulus of one cycle
    def compose(self):
        model = self.model
        inp = CycleInputs(rst_n=self.rst_n, sweep_busy=int(self.sweep_busy()))
        commit = redirect = None
        intents = (None, None)
        ready = self.rst_n and not inp.sweep_busy
        if ready and model.started:
            commit, redirect, intents = self.backend.propose(self.cycle, model)
        if self.inject_commit is not None:
            commit, self.inject_commit = self.inject_commit, None
        if self.inject_redirect is not None:
            redirect, self.inject_redirect = self.inject_redirect, None
        if self.hold_commit is not None:
            commit = self.hold_commit
        if self.hold_redirect is not None:
            redirect = self.hold_redirect
        if not self.rst_n:
            if commit is None and self.noise.random() < 0.5:
                commit = self.backend.random_commit(self.noise.getrandbits(6))
            if redirect is None and self.noise.random() < 0.5:
                redirect = self.backend.redirect_for(self.fetch_dummy(), "cfi")
        inp.commit_valid = int(commit is not None)
        inp.commit = commit
        inp.redirect_valid = int(redirect is not None)
        inp.redirect = redirect

        restart_target = None
        if ready:
            commit_legal, _ = model.classify_commit(inp)
            redirect_class = model.classify_redirect(inp, commit_legal)
            if redirect_class in ("start", "legal", "void"):
                restart_target = redirect["target"]
        if self.rst_n:
            fire, s1, s2, s3 = self.pred.propose(
                restart_target,
                int(model.free() >= 2),
                int(model.free() >= 1),
                model.bpu_idx(),
            )
        else:
            fire, s1, s2, s3 = 0, None, None, None
        inp.s0_fire, inp.s1, inp.s2, inp.s3 = fire, s1, s2, s3
        inp.req_ready = self.fetch.ready()
        return inp, intents

    def fetch_dummy(self):
        return Fetched(0, dict(idx=self.noise.getrandbits(6), start_pc=0, end_offset=15))

    def drive(self, inp):
        dut = self.dut
        noise = self.noise
        dut.rst_ni.value = inp.rst_n
        # The bench runs the sweep after reset only and never flushes the tables
        dut.sweep_init_i.value = inp.sweep_busy
        dut.reg_ftq_flush_i.value = 0
        dut.ifu_bpu_req_ready_i.value = inp.req_ready
        dut.exu_bpu_redirect_valid_i.value = inp.redirect_valid
        dut.exu_bpu_redirect_i.value = (
            REDIRECT.pack(**inp.redirect) if inp.redirect else noise.getrandbits(REDIRECT.width)
        )
        dut.rob_bpu_commit_valid_i.value = inp.commit_valid
        dut.rob_bpu_commit_i.value = (
            COMMIT.pack(**inp.commit) if inp.commit else noise.getrandbits(COMMIT.width)
        )
        dut.pred_ftq_s0_fire_i.value = inp.s0_fire
        dut.pred_ftq_s1_i.value = (
            PRED_S1.pack(valid=1, **inp.s1) if inp.s1 else invalid_word(noise, PRED_S1)
        )
        dut.pred_ftq_s2_i.value = (
            PRED_S2.pack(valid=1, **inp.s2) if inp.s2 else invalid_word(noise, PRED_S2)
        )
        dut.pred_ftq_s3_i.value = (
            self.layout.pred_s3.pack(valid=1, **inp.s3)
            if inp.s3
            else invalid_word(noise, self.layout.pred_s3)
        )
        # Walk the scan read port over every entry for the checker to compare,
        # and skip some loads so that the checker sees the register hold
        dut.pf_ftq_rd_idx_i.value = (self.cycle * 37) % DEPTH
        dut.pf_ftq_scan_load_i.value = int(self.scan_noise.random() < 0.75)

    # Checks
    def fail(self, message, inp=None, out=None):
        model = self.model
        detail = (
            f"{self.name} cycle {self.cycle}: {message}\n"
            f"  queue: started {model.started} commit {model.commit} fetch {model.fetch} "
            f"bpu {model.bpu} live {model.live()}"
        )
        if inp is not None:
            detail += (
                f"\n  inputs: redirect {inp.redirect} commit {inp.commit} s0 {inp.s0_fire} "
                f"s1 {inp.s1 is not None} s2 {inp.s2} s3 {inp.s3 is not None} ready {inp.req_ready}"
            )
        for line in self.history[-6:]:
            detail += "\n  earlier: " + line
        self.log.error("%s", detail)
        raise Mismatch(detail)

    def compare(self, exp, out, inp):
        if not inp.rst_n:
            idle = dict(
                redirect_ready=out.redirect_ready,
                commit_ready=out.commit_ready,
                req_valid=out.req_valid,
                flush_valid=out.flush_valid,
                restart_valid=out.restart["valid"],
                u1_valid=out.u1["valid"],
                u2_valid=out.u2_valid,
                u3_valid=out.u3_valid,
                **{f"err_{port}_valid": out.err[port][0] for port in ERR_PORTS},
            )
            busy = [name for name, value in idle.items() if value]
            if busy:
                self.fail(f"outputs active during reset: {busy}", inp, out)
            return

        # Ready
        if out.redirect_ready != exp.ready or out.commit_ready != exp.ready:
            self.fail(
                f"ready redirect {out.redirect_ready} commit {out.commit_ready}, expected {exp.ready}",
                inp,
                out,
            )

        # Restart
        if out.restart["valid"] != int(exp.restart is not None):
            self.fail(
                f"restart valid {out.restart['valid']}, expected {int(exp.restart is not None)}"
                f" ({exp.redirect_class} redirect)",
                inp,
                out,
            )
        if exp.restart is not None and out.restart["target"] != exp.restart:
            self.fail(f"restart target {out.restart['target']:#x}, expected {exp.restart:#x}", inp, out)

        # Flush
        if out.flush_valid != int(exp.flush is not None):
            self.fail(f"flush valid {out.flush_valid}, expected flush {exp.flush}", inp, out)
        if exp.flush is not None and out.flush_idx != exp.flush:
            self.fail(f"flush names {out.flush_idx}, expected {exp.flush}", inp, out)

        # Fetch request
        self.compare_request(exp, out, inp)

        # Queue state towards the predictor
        if exp.check_room:
            seen = (out.room, out.room_last, out.bpu_idx)
            wanted = (exp.room, exp.room_last, exp.bpu_idx)
            if seen != wanted:
                self.fail(f"room, room_last, idx {seen}, expected {wanted}", inp, out)

        # Update pipeline
        if out.u1["valid"] != int(exp.u1 is not None):
            self.fail(f"u1 valid {out.u1['valid']}, expected {exp.u1}", inp, out)
        if exp.u1 is not None:
            for name, value in exp.u1.items():
                if out.u1[name] != value:
                    self.fail(f"u1 {name} {out.u1[name]:#x}, expected {value:#x}", inp, out)
        for stage, valid, idx, wanted in (
            ("u2", out.u2_valid, out.u2_idx, exp.u2),
            ("u3", out.u3_valid, out.u3_idx, exp.u3),
        ):
            if valid != int(wanted is not None) or (wanted is not None and idx != wanted):
                self.fail(f"{stage} valid {valid} idx {idx}, expected {wanted}", inp, out)

        # Error reports, each in the cycle of its drop
        for port in ERR_PORTS:
            valid, idx = out.err[port]
            wanted = exp.errors.get(port)
            if valid != int(wanted is not None) or (wanted is not None and idx != wanted):
                seen = f"idx {idx}" if valid else "none"
                self.fail(f"{port} error {seen}, expected {wanted}", inp, out)

    def compare_request(self, exp, out, inp):
        model = self.model
        if exp.req_void_from is not None:
            if out.req_valid:
                request = FETCH_REQ.unpack(out.req)
                voided = model.request_voided(request["idx"], exp.req_void_from)
                if out.req != exp.req and not voided:
                    self.fail(
                        f"request {describe_request(out.req)} is neither the expected "
                        f"{describe_request(exp.req)} nor voided by the flush of "
                        f"{exp.req_void_from}",
                        inp,
                        out,
                    )
            return
        if exp.req_may_drop and not out.req_valid:
            return
        if out.req_valid != int(exp.req is not None):
            self.fail(
                f"request valid {out.req_valid} ({describe_request(out.req)}), "
                f"expected {describe_request(exp.req)}",
                inp,
                out,
            )
        if exp.req is not None and out.req != exp.req:
            self.fail(
                f"request {describe_request(out.req)}, expected {describe_request(exp.req)}",
                inp,
                out,
            )

    # One cycle
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        inp, intents = self.compose()
        self.drive(inp)
        await ReadOnly()
        out = Outputs(dut, self.layout)
        exp = self.model.evaluate(inp)
        self.compare(exp, out, inp)
        taken = bool(inp.rst_n and out.req_valid and inp.req_ready)
        kept = taken
        if taken and exp.req_void_from is not None:
            idx = FETCH_REQ.unpack(out.req)["idx"]
            kept = not self.model.request_voided(idx, exp.req_void_from)
        self.account(exp, out, inp, intents, taken)
        self.model.advance(taken)
        if not inp.rst_n:
            self.pred.reset()
            self.fetch.reset()
            self.backend.reset()
        else:
            self.pred.advance()
            if exp.commit_class == "legal":
                self.check_committed_request(inp.commit["idx"])
            self.fetch.observe(
                self.cycle,
                out.flush_idx if out.flush_valid else None,
                out.req if kept else None,
            )
            self.backend.applied(self.cycle, exp.commit_class, exp.redirect_class, inp.redirect)
            if self.sweep_left:
                self.sweep_left -= 1
        if inp.rst_n and out.u1["valid"]:
            self.u1_seen.append((self.cycle, dict(out.u1)))
            if len(self.u1_seen) > 256:
                del self.u1_seen[:128]
        if self.trace:
            self.log.info("%s", self.history[-1] if self.history else f"cycle {self.cycle}")
        self.last = (inp, exp, out)
        self.cycle += 1
        if self.cycle >= self.next_progress:
            self.next_progress += PROGRESS_CYCLES
            self.progress()

    def check_committed_request(self, idx):
        head = self.fetch.held[0] if self.fetch.held else None
        entry = self.model.entry(idx)
        if head is None or head.idx != idx:
            self.fail(f"commit of entry {idx} that fetch does not hold")
        if entry.final is None:
            self.fail(f"commit of entry {idx} that never passed s2")
        wanted = dict(entry.final, idx=idx)
        seen = head.request
        if seen != wanted:
            self.fail(
                f"last request of committed entry {idx} was {seen}, final prediction {wanted}"
            )

    def account(self, exp, out, inp, intents, taken):
        stats = self.stats
        model = self.model
        if not inp.rst_n:
            return
        stats["cycles"] += 1
        if model.started:
            stats["started_cycles"] += 1
        live = model.live()
        if live == DEPTH:
            stats["full_cycles"] += 1
        if live == DEPTH - 1:
            stats["room_low_cycles"] += 1
        if taken:
            stats["requests"] += 1
            request = FETCH_REQ.unpack(out.req)
            stats[f"request_kind_{KIND_NAMES[request['kind']]}"] += 1
            if request["rvc"]:
                stats["request_rvc"] += 1
            if inp.s1 is not None and inp.s1["idx"] == model.fetch_idx():
                stats["request_from_s1"] += 1
        if inp.s0_fire:
            stats["s0_fires"] += 1
        if exp.override:
            stats["overrides"] += 1
            stats[f"override_{override_change(model.entry(inp.s2['idx']), inp.s2['pred'])}"] += 1
            position_fetch = idx_distance(model.fetch_idx(), model.commit)
            position_i = idx_distance(inp.s2["idx"], model.commit)
            if model.fetch == model.bpu or position_fetch > position_i:
                stats["override_rollback"] += 1
            elif position_fetch == position_i:
                stats["override_at_fetch"] += 1
            else:
                stats["override_unsent"] += 1
        if self.pred.waiting_last:
            stats["wait_for_commit_cycles"] += 1
        if exp.commit_class:
            stats[f"commit_{exp.commit_class}"] += 1
        if exp.redirect_class:
            stats[f"redirect_{exp.redirect_class}"] += 1
            redirect = inp.redirect
            if exp.redirect_class in ("legal", "void"):
                kind = KIND_NAMES[redirect["kind"]]
                if redirect["kind"] == 0 and redirect["replay"]:
                    kind += "_replay"
                    if exp.void:
                        kind += "_empty" if redirect["empty"] else "_start"
                stats[f"kind_{kind}"] += 1
                if redirect["idx"] == model.commit_idx():
                    stats[f"redirect_oldest_{exp.redirect_class}"] += 1
                if (redirect["idx"] + 1) & IDX_MASK == model.bpu_idx():
                    stats[f"redirect_youngest_{exp.redirect_class}"] += 1
                if live == DEPTH:
                    stats["redirect_full"] += 1
                if live >= DEPTH - 1:
                    stats["redirect_room_low"] += 1
                if self.last and self.last[1].redirect_class in ("legal", "void"):
                    stats["redirect_back_to_back"] += 1
                if self.pred.s2 is not None and self.pred.s2.override:
                    stats["redirect_over_override"] += 1
            if exp.commit_class and exp.redirect_class in ("legal", "void", "illegal"):
                same = inp.commit["idx"] == redirect["idx"]
                stats[f"redirect_commit_{'same' if same else 'other'}"] += 1
        if exp.commit_class == "legal" and self.last and self.last[1].redirect_class == "legal":
            if self.last[0].redirect["idx"] == inp.commit["idx"]:
                stats["commit_after_redirect"] += 1
        for port in exp.errors:
            stats[f"error_{port}"] += 1
        line = f"cycle {self.cycle}"
        if exp.redirect_class:
            line += f" redirect {exp.redirect_class} {inp.redirect['idx']}"
        if exp.commit_class:
            line += f" commit {exp.commit_class} {inp.commit['idx']}"
        if exp.override:
            line += f" override {inp.s2['idx']}"
        if taken:
            line += f" request {FETCH_REQ.unpack(out.req)['idx']}"
        self.history.append(line)
        if len(self.history) > 64:
            del self.history[:32]

    def progress(self):
        stats = self.stats
        self.log.info(
            "%s: cycle %d, %d requests, %d commits, %d redirects, %d overrides, live %d",
            self.name,
            self.cycle,
            stats["requests"],
            stats["commit_legal"],
            stats["redirect_legal"] + stats["redirect_void"],
            stats["overrides"],
            self.model.live(),
        )

    def summary(self):
        self.progress()
        keys = sorted(key for key in self.stats if key not in ("cycles",))
        self.log.info(
            "%s: counts %s", self.name, ", ".join(f"{key} {self.stats[key]}" for key in keys)
        )

    # Steps for directed tests
    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        if not condition():
            self.fail(f"{what} not seen within {limit} cycles")

    async def wait_sweep(self):
        await self.run_until(lambda: not self.sweep_busy(), SWEEP_CYCLES + 8, "end of sweep")

    async def start_queue(self, target=None):
        """Give the start redirect in the first cycle after the sweep."""
        await self.wait_sweep()
        if target is None:
            target = self.rng.getrandbits(38)
        redirect = self.backend.redirect_for(self.fetch_dummy(), "cfi")
        redirect["target"] = target
        self.inject_redirect = redirect
        await self.step()
        inp, exp, out = self.last
        if exp.redirect_class != "start" or not out.restart["valid"]:
            self.fail("start redirect not taken in the first cycle after the sweep")
        self.log.info("%s: cycle %d, start at %#x", self.name, self.cycle - 1, target)
        return target

    def eligible(self, predicate=lambda item: True):
        cycle = self.cycle
        return [
            item
            for item in self.fetch.held
            if cycle >= item.cycle + 4 and predicate(item)
        ]

    def expect(self, condition, message):
        if not condition:
            self.fail(message)

    async def drain(self, limit=2000):
        """Stop prediction and redirects, then commit every entry."""
        self.pred.paused = True
        self.backend.redirects_enabled = False
        self.backend.commits_enabled = True
        self.backend.p_illegal_commit = 0.0
        self.backend.p_illegal_redirect = 0.0
        self.backend.p_commit_stall = 0.0
        self.backend.commit_stall = 0
        self.fetch.forced = None
        self.fetch.p_stall = 0.0
        await self.run_until(
            lambda: self.model.live() == 0
            and self.model.u1 is None
            and self.model.u2 is None
            and self.model.u3 is None,
            limit,
            "empty queue after drain",
        )
        await self.run(2)
        inp, exp, out = self.last
        self.expect(out.room and out.room_last, "queue drained but room is low")
        self.expect(not self.fetch.held, "fetch still holds requests after the drain")
        self.pred.paused = False
        self.backend.redirects_enabled = True
