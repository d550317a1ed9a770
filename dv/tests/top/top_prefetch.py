# Prefetch and miss-queue scoreboard and cases

import json
import os
import random
from collections import Counter, deque

import cocotb

from model.control import CTRL_ADDR, CTRL_ENABLES, CTRL_PF_EN, ERR_ADDR, EVENT_COUNTERS
from model.prefetch import (
    MQ_DEMAND_RESERVE,
    PF_COUNTERS,
    PROBE_LATENCY,
    FillBeat,
    Inputs,
    MissQueue,
    Outcome,
    PrefetchError,
    ScanChecker,
    State,
    block_lines,
    in_window,
)
from top_backend import Knobs
from top_bench import RESET, Bench, CheckFailure
from top_cases import Harness, load_program, required, settings
from top_memory import LINE_SHIFT, PAGE_LINES, MemoryKnobs

COUNTER_BASE = 0x040
FIRST_COUNTER = 24
ERR_FILL = 1 << 2
ERR_FILL_ID_SHIFT = 24
ERR_FILL_ID_MASK = 0xF
CTRL_ALL = CTRL_ENABLES | CTRL_PF_EN

# Prefetch and miss-queue events in the low bits of events_t, as (counter, lowest bit, width)
EVENT_BITS = (
    ("FILL_PROTOCOL_ERRORS", 0, 1),
    ("STALE_DROPS", 1, 1),
    ("FILL_ERRORS", 2, 1),
    ("DEMAND_LATE", 3, 1),
    ("DEMAND_MISSES", 4, 1),
    ("PF_FLUSHED", 5, 5),
    ("PF_ISSUED", 10, 1),
    ("PF_NO_XLATE", 11, 1),
    ("PF_PRESENT", 12, 1),
    ("PF_PROBES", 13, 1),
)

# Cover point of each fill fault of the L2 model
PROTOCOL_COVER = {
    "orphan": "mq_protocol_unknown_id",
    "extra": "mq_protocol_after_last",
    "unasked": "mq_protocol_unasked",
}

# Cycles of stimulus kept for a failure report
HISTORY_CYCLES = 6

# Longest wait of a demand miss for probe responses with space in the queue
RESPONSE_WAIT_LIMIT = PROBE_LATENCY + 1


def decode_events(value):
    return Counter({name: (value >> low) & ((1 << width) - 1) for name, low, width in EVENT_BITS})


def bench_event_names():
    """Event names of events_t that feed counters 24 to 33, where the bench decodes them."""
    by_counter = {counter: event for event, counter in EVENT_COUNTERS.items()}
    return {name: by_counter[name] for name in PF_COUNTERS if name in by_counter}


class PrefetchScoreboard:
    """Compares the prefetch and L2 ports with the model in every cycle."""

    def __init__(self, bench, dut, log):
        self.bench = bench
        self.dut = dut
        self.log = log
        self.model = MissQueue()
        self.scan = ScanChecker()
        self.cover = Counter()
        self.stats = Counter()
        self.history = deque(maxlen=HISTORY_CYCLES)
        self.event_names = bench_event_names()
        self.cycle_events = {}
        self.pf_en_log = [(-1, True)]
        self.apb_seen = 0
        self.request_order = []
        self.totals_log = deque(maxlen=4096)
        self.response_wait = 0
        self.entry_wait = 0
        self.last_pf_en = True
        self.last_refill = None
        self.held_probe = None
        self.reissued_ages = set()
        self.pre_reset_live = False
        bench.memory.add_observer(self.observe)
        bench.memory.event_model = self.bench_events

    # Registers

    def pf_en_at(self, cycle):
        for first, value in reversed(self.pf_en_log):
            if first <= cycle:
                return value
        return True

    def _take_registers(self):
        completed = self.bench.apb.completed
        if self.apb_seen > len(completed):
            self.apb_seen = 0
        for transfer in completed[self.apb_seen :]:
            if transfer.write and transfer.addr == CTRL_ADDR and not transfer.slverr:
                self.pf_en_log.append((transfer.access_cycle + 1, bool(transfer.wdata & CTRL_PF_EN)))
            if transfer.write and transfer.addr == ERR_ADDR and not transfer.slverr and transfer.wdata & ERR_FILL:
                self.model.clear_error()
        self.apb_seen = len(completed)

    # One cycle

    def observe(self, cycle, values):
        try:
            self._observe(cycle, values)
        except PrefetchError as error:
            raise CheckFailure(self._report(cycle, values, str(error))) from None

    def _observe(self, cycle, values):
        self._take_registers()
        bench = self.bench
        if values["reset"] or bench.phase == RESET:
            if self.model.active:
                self.pre_reset_live = any(
                    entry.state in (State.ISSUED, State.FILL1, State.FILLED) for entry in self.model.entries
                )
                if self.pre_reset_live:
                    self.cover["mq_reset_fills_outstanding"] += 1
            self.model.reset()
            self.scan.reset()
            self.request_order = []
            self.cycle_events = {}
            self.pf_en_log = [(-1, True)]
            self.apb_seen = len(bench.apb.completed)
            return
        if cycle < bench.release_cycle + 2:
            self._check_quiet(cycle, values)
            return
        if not self.model.active:
            self.model.start(cycle)
            self.log.info("cycle %d: miss queue model out of reset", cycle)

        model = self.model
        expected = model.outputs()
        inputs = self._inputs(values)
        self.history.append(self._stimulus(cycle, values))
        self._compare(cycle, values, expected)
        pf_en = self.pf_en_at(cycle)
        self._check_probe(cycle, values, expected, pf_en)
        before = self._snapshot()
        step = model.step(inputs)
        self._check_events(cycle, values, step)
        self._cover(cycle, values, inputs, expected, step, before, pf_en)
        if inputs.probe_taken:
            self.scan.accepted(cycle, inputs.probe_idx, values["probe_vline_o"])
        if step.inval_taken:
            self.scan.invalidated()
        self.totals_log.append((cycle + 1, Counter(model.totals)))

    def _check_quiet(self, cycle, values):
        busy = [
            name
            for name in ("probe_valid_o", "l2_req_valid_o", "refill_valid_o", "miss_ready_o", "fill_ready_o", "inval_ready_o")
            if values[name]
        ]
        if busy:
            self.fail(cycle, values, f"{', '.join(busy)} high before the block leaves reset")

    def _inputs(self, values):
        release = None
        if values["trace_release_valid_o"]:
            release = (values["trace_release_first_o"], values["trace_release_count_o"])
        fill = FillBeat(values["fill_id_i"], values["fill_data_i"], bool(values["fill_last_i"]), bool(values["fill_error_i"]))
        return Inputs(
            miss_valid=bool(values["miss_valid_i"]),
            miss_line=values["miss_pline_i"],
            probe_taken=bool(values["probe_valid_o"] and values["probe_ready_i"]),
            probe_idx=values["trace_pf_probe_idx_o"],
            rsp_valid=bool(values["probe_rsp_valid_i"]),
            rsp_outcome=Outcome(values["probe_rsp_outcome_i"]),
            rsp_line=values["probe_rsp_pline_i"],
            release=release,
            req_ready=bool(values["l2_req_ready_i"]),
            fill_valid=bool(values["fill_valid_i"]),
            fill=fill,
            refill_ready=bool(values["refill_ready_i"]),
            inval_valid=bool(values["inval_valid_i"]),
        )

    # Port checks

    def _compare(self, cycle, values, expected):
        wrong = []
        for port, want in (
            ("miss_ready_o", expected.miss_ready),
            ("fill_ready_o", expected.fill_ready),
            ("inval_ready_o", expected.inval_ready),
        ):
            if bool(values[port]) != want:
                wrong.append(f"{port} model {int(want)} seen {values[port]}")
        request = expected.request
        want = None if request is None else (request.line, request.id, int(request.prefetch))
        seen = None
        if values["l2_req_valid_o"]:
            seen = (values["l2_req_pline_o"], values["l2_req_id_o"], values["l2_req_prefetch_o"])
        if want != seen:
            wrong.append(f"L2 request model {self._request_text(want)} seen {self._request_text(seen)}")
        refill = expected.refill
        want = None
        if refill is not None:
            want = (refill.line, refill.beat, refill.data, int(refill.last), int(refill.error), int(refill.demand))
        seen = None
        if values["refill_valid_o"]:
            seen = tuple(
                values[name]
                for name in ("refill_pline_o", "refill_beat_o", "refill_data_o", "refill_last_o", "refill_error_o", "refill_demand_o")
            )
        if want != seen:
            wrong.append(f"refill model {self._refill_text(want)} seen {self._refill_text(seen)}")
        if wrong:
            self.fail(cycle, values, "; ".join(wrong))

    @staticmethod
    def _request_text(request):
        if request is None:
            return "none"
        return f"(line {request[0]:#x} id {request[1]} prefetch {request[2]})"

    @staticmethod
    def _refill_text(refill):
        if refill is None:
            return "none"
        line, beat, data, last, error, demand = refill
        return f"(line {line:#x} beat {beat} data ..{data & 0xFFFF:04x} last {last} error {error} demand {demand})"

    def _check_probe(self, cycle, values, expected, pf_en):
        fetch_ptr = values["trace_fetch_ptr_o"]
        final_ptr = values["trace_final_ptr_o"]
        last = self.scan.last
        release = bool(values["trace_release_valid_o"])
        moved_back = self.scan.pointers(fetch_ptr, final_ptr, release)
        if moved_back:
            self.cover["pf_final_moved_back"] += 1

        # A probe taken for an entry that the redirect voided, or held for one that fetch passed
        if (moved_back or release) and last is not None and not in_window(last.idx, fetch_ptr, final_ptr):
            if ((last.idx - fetch_ptr) & 0x3F) < 32:
                self.cover["pf_final_behind_scan"] += 1
        held = self.held_probe
        if held is not None and not in_window(held, fetch_ptr, final_ptr) and ((fetch_ptr - held - 1) & 0x3F) < 32:
            self.cover["pf_fetch_passes_scan"] += 1
        self.held_probe = None
        if not values["probe_valid_o"]:
            return
        idx = values["trace_pf_probe_idx_o"]
        line = values["probe_vline_o"]
        faults = self.scan.check(cycle, idx, line, fetch_ptr, final_ptr, pf_en, expected.room, None)
        if faults:
            self.fail(cycle, values, f"illegal probe of entry {idx} line {line:#x}: {'; '.join(faults)}")
        taken = bool(values["probe_ready_i"])
        if not taken:
            self.held_probe = idx

        # The bench wrote the entry's final prediction at least a cycle before the scan could read it
        lines = self._entry_lines(idx)
        if lines is None:
            self.fail(cycle, values, f"probe of entry {idx}, which holds no final prediction")
        if line not in lines:
            shown = ", ".join(f"{value:#x}" for value in lines)
            self.fail(cycle, values, f"probe of entry {idx} carries line {line:#x}, not a line of the entry ({shown})")
        if not taken:
            return
        if len(lines) == 2 and line == lines[1]:
            self.cover["pf_line_b"] += 1
        fault = self.scan.order(idx, line, fetch_ptr, final_ptr, lines)
        if fault:
            self.fail(cycle, values, f"scan order broken: {fault}")

    def _entry_lines(self, idx):
        entry = self.bench.scoreboard.model.entry(idx)
        if entry is None:
            return None
        final = entry.final
        end_wide = False
        for slot in range(len(final.slot_valid)):
            if final.slot_valid[slot] and final.slot_taken[slot]:
                end_wide = not entry.meta.slots[slot].rvc
                break
        return block_lines(final.start_pc, final.pred.end_offset, final.pred.taken, end_wide)

    def _check_events(self, cycle, values, step):
        """Events on trace, each in the cycle of the transfer or the decision that raises it."""
        seen = decode_events(int(self.dut.trace_events_o.value))
        due = Counter({name: step.events[name] for name in PF_COUNTERS})
        wrong = [name for name in PF_COUNTERS if seen[name] != due[name]]
        if wrong:
            details = ", ".join(f"{name} model {due[name]} seen {seen[name]}" for name in wrong)
            self.fail(cycle, values, f"events differ from the model: {details}")
        self.cycle_events[cycle] = due

    def bench_events(self, cycle):
        """Every prefetch and miss-queue event of a cycle, for the bench's own event check."""
        due = self.cycle_events.pop(cycle, Counter())
        return {event: due[name] for name, event in self.event_names.items()}

    # Cover points and figures

    def _snapshot(self):
        model = self.model
        return {
            "states": [entry.state for entry in model.entries],
            "lines": [entry.line for entry in model.entries],
            "stale": [entry.stale for entry in model.entries],
            "demand": [entry.demand for entry in model.entries],
            "skid": len(model.skid),
            "head": model.skid[0].id if model.skid else None,
            "midway": model.midway,
            "spare": model.spare(),
            "inflight": model.inflight(),
            "due": model.due() is not None,
            "write": model.write,
            "request": model.request,
            "inval_last": model.inval_last,
        }

    def _cover(self, cycle, values, inputs, expected, step, before, pf_en):
        cover = self.cover
        states = before["states"]
        if step.c_result is not None:
            cover[f"mq_{step.c_kind}_{step.c_result}"] += 1
            if step.c_kind == "demand" and step.c_result == "open":
                line = inputs.miss_line
                for number, state in enumerate(states):
                    if state == State.FREE or before["lines"][number] != line:
                        continue
                    if state == State.RETIRING:
                        cover["mq_demand_skips_retiring"] += 1
                    elif before["stale"][number]:
                        cover["mq_demand_skips_stale"] += 1
        if step.c_result == "drop_w" and before["write"].merge:
            cover["mq_prefetch_meets_w_merge"] += 1
        if step.c_result == "drop_retiring" and self.model.entries[step.c_entry].age in self.reissued_ages:
            cover["mq_retiring_after_reissue"] += 1
        if step.reissued is not None:
            self.reissued_ages.add(self.model.entries[step.reissued].age)
        if step.events["DEMAND_LATE"]:
            cover["mq_demand_late"] += 1
        if step.events["PF_NO_XLATE"]:
            cover["pf_no_xlate"] += 1

        # Demand miss waits
        waiting = inputs.miss_valid and not expected.miss_ready
        if waiting and before["due"]:
            self.response_wait += 1
            cover["mq_demand_waits_for_results"] += 1
            if self.response_wait > RESPONSE_WAIT_LIMIT:
                self.fail(cycle, values, f"demand miss waited {self.response_wait} cycles for probe responses")
        elif waiting:
            if before["spare"] < 1:
                cover["mq_demand_waits_for_entry"] += 1
                self.entry_wait += 1
            else:
                self.response_wait += 1
        else:
            if self.response_wait:
                self.stats["response_wait_max"] = max(self.stats["response_wait_max"], self.response_wait)
            if self.entry_wait:
                self.stats["entry_wait_max"] = max(self.stats["entry_wait_max"], self.entry_wait)
            self.response_wait = 0
            self.entry_wait = 0
        if before["spare"] < 1 + MQ_DEMAND_RESERVE and before["inflight"]:
            cover["mq_full_probes_in_flight"] += 1
        if step.miss_taken and cycle == self.bench.release_cycle + 2:
            cover["mq_miss_first_cycle"] += 1

        # Invalidation
        if inputs.inval_valid and before["midway"]:
            cover["mq_inval_waits_midline"] += 1
        if step.inval_taken:
            cover["mq_inval"] += 1
            for number in step.freed_by_inval:
                if states[number] == State.WAIT:
                    cover["mq_inval_frees_wait"] += 1
                elif states[number] == State.RETIRING:
                    cover["mq_inval_frees_retiring"] += 1
            if any(states[number] == State.ISSUED for number in step.staled):
                cover["mq_inval_stales_issued"] += 1
            if before["skid"] and step.staled:
                cover["mq_inval_stales_skid"] += 1
            if any(state == State.WAIT and before["demand"][number] for number, state in enumerate(states)):
                cover["mq_inval_keeps_demand"] += 1
            if inputs.miss_valid and not expected.miss_ready:
                cover["mq_inval_demand_waiting"] += 1
            if before["request"] is not None and before["request"].id in step.staled:
                cover["mq_inval_request_held"] += 1
        if step.reissued is not None:
            cover["mq_reissue"] += 1
        if step.dropped is not None:
            cover["mq_stale_beat_dropped"] += 1
        if (
            self.last_refill is not None
            and self.last_refill.beat == 0
            and expected.refill is None
            and before["inval_last"]
        ):
            cover["mq_first_beat_withdrawn"] += 1
        self.last_refill = expected.refill if expected.refill is not None and not inputs.refill_ready else None

        # Redirect release
        if inputs.release is not None:
            first, count = inputs.release
            spared = [
                number
                for number, state in enumerate(states)
                if state == State.WAIT
                and not before["demand"][number]
                and ((self.model.entries[number].idx - first) & 0x3F) < count
                and number not in step.freed_by_release
            ]
            if step.freed_by_release:
                cover["mq_release_frees"] += 1
            if spared:
                cover["mq_release_spares_merge"] += 1

        # Skid head held for a merge
        write = before["write"]
        if write is not None and write.merge and before["head"] == write.entry:
            cover["mq_head_held_for_merge"] += 1

        # Backpressure
        if expected.refill is not None and not inputs.refill_ready:
            cover["mq_refill_held"] += 1
        if expected.request is not None and not inputs.req_ready:
            cover["mq_l2_request_held"] += 1
        if before["skid"] >= 2:
            cover["mq_skid_full"] += 1

        # Fills
        if step.request_taken is not None:
            self.request_order.append(step.request_taken.id)
        if step.fill_taken and step.fill_error is None and not inputs.fill.last:
            number = inputs.fill.id
            if number in self.request_order:
                if self.request_order.index(number) > 0:
                    cover["mq_fill_out_of_order"] += 1
                self.request_order.remove(number)
        if step.fill_error is not None:
            kinds = [kind for taken, kind, _ in self.bench.l2.fault_log if taken == cycle]
            for kind in kinds:
                # Count the first beat only, which nothing but the request register refuses
                if kind == "unasked" and (inputs.fill.last or states[inputs.fill.id] != State.ISSUED):
                    continue
                cover[PROTOCOL_COVER[kind]] += 1
        refill = step.refill_taken
        if refill is not None and refill.error:
            cover["mq_error_demand_line" if refill.demand else "mq_error_prefetch_line"] += 1

        # PF_EN
        if self.last_pf_en and not pf_en and before["inflight"]:
            cover["pf_en_cleared_in_flight"] += 1
        if not self.last_pf_en and pf_en:
            cover["pf_en_set_again"] += 1
        self.last_pf_en = pf_en

        if inputs.probe_taken:
            cover["pf_probe"] += 1

    # Failure reports

    def _stimulus(self, cycle, values):
        parts = []
        if values["miss_valid_i"]:
            parts.append(f"miss {values['miss_pline_i']:#x}")
        if values["probe_valid_o"]:
            taken = "*" if values["probe_ready_i"] else ""
            parts.append(f"probe{taken} {values['probe_vline_o']:#x} entry {values['trace_pf_probe_idx_o']}")
        if values["probe_rsp_valid_i"]:
            parts.append(f"response {Outcome(values['probe_rsp_outcome_i']).name.lower()} {values['probe_rsp_pline_i']:#x}")
        if values["l2_req_ready_i"]:
            parts.append("L2 ready")
        if values["fill_valid_i"]:
            parts.append(
                f"fill id {values['fill_id_i']} last {values['fill_last_i']} error {values['fill_error_i']}"
            )
        if values["refill_ready_i"]:
            parts.append("refill ready")
        if values["inval_valid_i"]:
            parts.append("invalidation")
        if values["trace_release_valid_o"]:
            parts.append(f"release first {values['trace_release_first_o']} count {values['trace_release_count_o']}")
        parts.append(f"fetch {values['trace_fetch_ptr_o']} final {values['trace_final_ptr_o']}")
        return f"cycle {cycle}: " + ", ".join(parts)

    def _report(self, cycle, values, text):
        lines = [f"cycle {cycle}: {text}", "  stimulus, last cycles:"]
        lines += [f"    {line}" for line in self.history]
        lines.append("  model queue before the cycle:")
        lines += [f"    {line}" for line in self.model.describe()] or ["    empty"]
        return "\n".join(lines)

    def fail(self, cycle, values, text):
        raise CheckFailure(self._report(cycle, values, text))

    # Counters

    def totals_at(self, cycle):
        """Model totals as the counters hold them in a cycle."""
        for visible, totals in reversed(self.totals_log):
            if visible <= cycle:
                return totals
        raise ValueError(f"model totals of cycle {cycle} are no longer kept")

    def report(self):
        totals = ", ".join(f"{name} {self.model.totals[name]}" for name in PF_COUNTERS)
        waits = ", ".join(f"{name} {value}" for name, value in sorted(self.stats.items()))
        return [f"prefetch model totals: {totals}", f"demand miss waits: {waits or 'none'}"]


# Harness with the memory models and the scoreboard

class PrefetchHarness(Harness):
    def __init__(self, dut, bench):
        super().__init__(dut, bench)
        bench.memory.attach(self.ports.memory)
        self.scoreboard = PrefetchScoreboard(bench, dut, dut._log)
        self.ctrl = CTRL_ALL
        self.redirect_taken = False

    @property
    def memory(self):
        return self.bench.memory

    async def cycle_end(self):
        applied = self.drive
        withdrawn = self.memory.cache.stats["miss_withdrawn_mid_line"]
        await super().cycle_end()
        if self.memory.cache.stats["miss_withdrawn_mid_line"] != withdrawn:
            self.scoreboard.cover["mq_miss_withdrawn"] += 1
        self.redirect_taken = (
            self.bench.started and applied.redirect is not None and bool(self.dut.redirect_ready_o.value)
        )
        self._withdraw_miss()

    def _withdraw_miss(self):
        """Withdraw a waiting demand miss for a line whose last beat the cache takes next.

        Holding the miss and refusing the beat can deadlock the queue, so the
        cache drops the miss, takes the beat and raises the miss again later
        if it still lacks the line.
        """
        bench = self.bench
        if bench.phase == RESET or self.drive.memory is None:
            return
        model = self.scoreboard.model
        cache = self.memory.cache
        drive = self.drive.memory
        if not model.active or cache.miss is None or not drive.miss_valid:
            return
        following = model.outputs()
        refill = following.refill
        if following.miss_ready or refill is None or not refill.last or refill.line != cache.miss:
            return
        drive.miss_valid = False
        drive.refill_ready = True
        cache.wanted.appendleft(cache.miss)
        cache.miss = None
        cache.miss_since = None
        self.scoreboard.cover["mq_miss_withdrawn"] += 1
        self.log.info("cycle %d: demand miss for line %#x withdrawn for its last beat", self.cycle + 1, refill.line)

    @property
    def knobs(self):
        return self.bench.memory.knobs

    async def run_until_cover(self, names, limit, steer=None):
        """Run until every named cover point is hit, steering the models each cycle."""
        cover = self.scoreboard.cover
        for _ in range(limit):
            if all(cover[name] for name in names):
                self.log.info("cycle %d: reached %s", self.cycle, ", ".join(names))
                return
            if steer is not None:
                steer(self)
            await self.run(1)
        missing = [name for name in names if not cover[name]]
        raise CheckFailure(f"cycle {self.cycle}: {', '.join(missing)} not reached within {limit} cycles")

    async def wait_apb(self, limit=60):
        await self.run_until(lambda: self.apb.idle, limit, "end of the APB transfers")

    async def set_pf_en(self, on):
        self.ctrl = CTRL_ALL if on else CTRL_ENABLES
        self.apb.write(CTRL_ADDR, self.ctrl)
        await self.wait_apb()
        self.log.info("cycle %d: PF_EN %d", self.cycle, int(on))

    async def check_counters(self):
        """Read counters 24 to 33 and compare them with the model's totals at the read."""
        reads = []
        for number, name in enumerate(PF_COUNTERS, FIRST_COUNTER):
            address = COUNTER_BASE + 8 * number
            reads.append((name, self.apb.read(address), self.apb.read(address + 4)))
        await self.wait_apb()
        wrong = []
        for name, low, high in reads:
            value = low.rdata | (high.rdata << 32)
            want = self.scoreboard.totals_at(low.setup_cycle)[name]
            if value != want:
                wrong.append(f"{name} read {value} in cycle {low.access_cycle}, model {want}")
        if wrong:
            raise CheckFailure(f"cycle {self.cycle}: counters differ from the model: {'; '.join(wrong)}")
        self.scoreboard.cover["mq_counters_checked"] += 1
        self.log.info(
            "cycle %d: counters 24 to 33 equal the model: %s",
            self.cycle,
            ", ".join(f"{name} {self.scoreboard.totals_at(low.setup_cycle)[name]}" for name, low, _ in reads),
        )

    async def counter_timing(self, names, reads):
        """Read counters back to back under traffic. Each read must hold every event up to
        the cycle before its access phase."""
        transfers = []
        for index in range(reads):
            name = names[index % len(names)]
            number = FIRST_COUNTER + PF_COUNTERS.index(name)
            transfers.append((name, self.apb.read(COUNTER_BASE + 8 * number)))
        await self.wait_apb(limit=4 * reads + 20)
        # A read returns the counter as it stands in its setup phase
        for name, read in transfers:
            want = self.scoreboard.totals_at(read.setup_cycle)[name] & 0xFFFF_FFFF
            if read.rdata != want:
                raise CheckFailure(
                    f"cycle {read.access_cycle}: {name} read {read.rdata}, model {want} "
                    f"(events up to cycle {read.setup_cycle - 1})"
                )
        self.scoreboard.cover["mq_counter_timing_checked"] += 1
        self.log.info("cycle %d: %d counter reads under traffic equal the model", self.cycle, reads)

    async def quiet_counters(self, limit=4000):
        """Stop probes and new demand misses, let the queue empty, then check the counters."""
        memory = self.memory
        memory.cache.quiesce = True
        await self.set_pf_en(False)
        model = self.scoreboard.model
        await self.run_until(
            lambda: memory.idle() and not any(entry.live for entry in model.entries) and not model.skid,
            limit,
            "empty miss queue",
        )
        await self.run(8)
        await self.check_counters()
        memory.cache.quiesce = False

    async def close(self, cover=()):
        """Counters, then the usual drain and cover points."""
        await self.quiet_counters()
        await self.drain()
        for line in self.scoreboard.report():
            self.log.info("%s", line)
        self.finish(cover)


def make_prefetch_bench(dut, memory_knobs, knobs=None):
    config = settings()
    program = load_program(config["program"])
    bench = Bench(program, config["seed"], knobs or Knobs(), dut._log, memory_knobs)
    dut._log.info(
        "program %s (%d instructions), seed %d, %d cycles",
        program.name,
        len(program.insts),
        config["seed"],
        config["cycles"],
    )
    harness = PrefetchHarness(dut, bench)
    bench.coverage = with_prefetch_cover(bench.coverage, harness.scoreboard)
    return harness, config


def with_prefetch_cover(coverage, scoreboard):
    def counts():
        merged = coverage()
        merged.update(scoreboard.cover)
        return merged

    return counts


# Memory settings: a cache of eight lines keeps fetch missing, so the scan has work
SMALL_CACHE = dict(sets=4, ways=2)


def small_cache(**changes):
    return MemoryKnobs(**{**SMALL_CACHE, **changes})


# Steering

class InvalidateWhen:
    """Raises an invalidation in the first cycle that a condition on the model holds."""

    def __init__(self, condition, spacing=40):
        self.condition = condition
        self.spacing = spacing
        self.last = -spacing

    def __call__(self, harness):
        cache = harness.memory.cache
        if cache.inval_pending or harness.cycle - self.last < self.spacing:
            return
        if self.condition(harness.scoreboard.model):
            cache.invalidate()
            self.last = harness.cycle


def has_state(model, state, demand=None):
    return any(
        entry.state == state and (demand is None or entry.demand == demand) and not entry.stale
        for entry in model.entries
    )


class StaleMergeScript:
    """Demand miss and invalidation in one cycle on an issued prefetch, then a probe result for its line."""

    def __init__(self):
        self.response_cycle = None
        self.line = None

    def __call__(self, harness):
        model = harness.scoreboard.model
        cache = harness.memory.cache
        drive = harness.drive.memory
        if drive is None or not model.active:
            return
        if self.response_cycle is not None:
            if harness.cycle + 1 == self.response_cycle:
                drive.probe_rsp_outcome = Outcome.MISSING
                drive.probe_rsp_pline = self.line
                self.response_cycle = None
            return

        # A probe taken in the cycle just run, none in the one before
        if model.probes[0] is not None or model.probes[1] is None:
            return
        following = model.outputs()
        if not (following.miss_ready and following.inval_ready) or cache.inval_pending or drive.miss_valid:
            return
        for entry in model.entries:
            if entry.state != State.ISSUED or not entry.requested or entry.demand or entry.stale:
                continue
            if entry.line in cache.tags or entry.line in cache.outstanding:
                continue
            drive.miss_valid = True
            drive.miss_pline = entry.line
            drive.inval_valid = True
            self.line = entry.line
            self.response_cycle = harness.cycle + 2
            harness.log.info(
                "cycle %d: demand miss and invalidation on issued prefetch line %#x", harness.cycle + 1, entry.line
            )
            return


class ReissueErrorScript:
    """A stale demand line whose dropped fill had an error is requested again, and a probe
    taken while the clean line installs answers missing."""

    def __init__(self):
        self.entry = None
        self.stage = "pick"
        self.age = None
        self.response_cycle = None

    def __call__(self, harness):
        model = harness.scoreboard.model
        cache = harness.memory.cache
        knobs = harness.knobs
        drive = harness.drive.memory
        if drive is None or not model.active:
            return
        if self.response_cycle is not None and harness.cycle + 1 == self.response_cycle:
            drive.probe_rsp_valid = True
            drive.probe_rsp_outcome = Outcome.MISSING
            drive.probe_rsp_pline = model.entries[self.entry].line
            self.response_cycle = None
            self.stage = "pick"
            return
        entry = model.entries[self.entry] if self.entry is not None else None

        # Pick a demand line in the request register and give its fill an error
        if self.stage == "pick":
            for number, candidate in enumerate(model.entries):
                if candidate.state == State.ISSUED and candidate.demand and not candidate.requested and not candidate.stale:
                    self.entry = number
                    self.age = candidate.age
                    knobs.error_rate = 1.0
                    self.stage = "request"
                    return
        elif entry is None or entry.age != self.age or entry.state == State.FREE:
            self.stage = "pick"
            knobs.error_rate = 0.0
        elif self.stage == "request" and entry.requested:
            knobs.error_rate = 0.0
            cache.invalidate()
            self.stage = "stale"
        elif self.stage == "stale" and entry.state == State.WAIT and not entry.stale:
            self.stage = "install"
        elif self.stage == "install":
            following = model.outputs()
            refill = following.refill
            if refill is not None and refill.last and refill.line == entry.line:
                drive.refill_ready = True
                self.stage = "probe"
        elif self.stage == "probe":
            # A probe taken in the install cycle answers two cycles later
            if model.probes[1] is not None:
                self.response_cycle = harness.cycle + 2
                self.stage = "answer"
            else:
                self.stage = "pick"


def raise_miss(harness, line):
    """Present a demand miss from the next cycle, held by the cache model until taken."""
    cache = harness.memory.cache
    drive = harness.drive.memory
    cache.miss = line
    cache.miss_since = harness.cycle + 1
    drive.miss_valid = True
    drive.miss_pline = line


def can_raise(harness, line=None):
    cache = harness.memory.cache
    drive = harness.drive.memory
    if drive is None or cache.miss is not None or drive.miss_valid or not harness.scoreboard.model.active:
        return False
    return line is None or (line not in cache.tags and line not in cache.outstanding)


class DemandOnScript:
    """A demand miss for the line of a prefetch entry in one state, taken in the next cycle."""

    def __init__(self, state):
        self.state = state

    def __call__(self, harness):
        model = harness.scoreboard.model
        if not can_raise(harness):
            return
        following = model.outputs()
        if not following.miss_ready:
            return
        for entry in model.entries:
            if entry.state != self.state or entry.demand or entry.stale or not can_raise(harness, entry.line):
                continue
            refill = following.refill
            if refill is not None and refill.last and refill.line == entry.line:
                continue
            raise_miss(harness, entry.line)
            return


class NewMissScript:
    """A stream of demand misses for lines outside the program, to fill the queue."""

    def __init__(self, first=0x7000000):
        self.next_line = first

    def __call__(self, harness):
        if can_raise(harness, self.next_line):
            raise_miss(harness, self.next_line)
            self.next_line += 1


class InvalWhileWaitingScript:
    """An invalidation presented in a cycle in which a demand miss waits with ready low."""

    def __call__(self, harness):
        model = harness.scoreboard.model
        cache = harness.memory.cache
        drive = harness.drive.memory
        if drive is None or not model.active or cache.inval_pending or not drive.miss_valid:
            return
        following = model.outputs()
        if not following.miss_ready and following.inval_ready:
            cache.invalidate()
            drive.inval_valid = True


class MergeInWriteScript:
    """A demand miss for the line that a probe result is opening in the write stage."""

    def __init__(self):
        self.line = None

    def __call__(self, harness):
        model = harness.scoreboard.model
        cache = harness.memory.cache
        drive = harness.drive.memory
        if drive is None or not model.active:
            return
        write = model.write
        line = self.line
        self.line = None
        if line is not None and write is not None and not write.merge and write.line == line:
            if model.outputs().miss_ready and cache.miss is None and not drive.miss_valid:
                drive.miss_valid = True
                drive.miss_pline = line
            return
        if drive.probe_rsp_valid and drive.probe_rsp_outcome == Outcome.MISSING:
            candidate = drive.probe_rsp_pline
            if candidate not in cache.tags and candidate not in cache.outstanding:
                self.line = candidate


class ReleaseMergeScript:
    """A demand miss for a waiting prefetch line in the cycle its redirect frees entries."""

    def __call__(self, harness):
        model = harness.scoreboard.model
        cache = harness.memory.cache
        drive = harness.drive.memory
        if drive is None or not model.active or not harness.redirect_taken:
            return
        if not model.outputs().miss_ready or cache.miss is not None or drive.miss_valid:
            return
        waiting = [
            entry
            for entry in model.entries
            if entry.state == State.WAIT and not entry.demand
            and entry.line not in cache.tags and entry.line not in cache.outstanding
        ]
        if waiting:
            youngest = max(waiting, key=lambda entry: entry.age)
            drive.miss_valid = True
            drive.miss_pline = youngest.line


class WithdrawScript:
    """A demand miss raised while probe responses are due, for a prefetch line whose beats wait in the skid buffer."""

    def __call__(self, harness):
        model = harness.scoreboard.model
        cache = harness.memory.cache
        drive = harness.drive.memory
        if drive is None or not model.active or cache.miss is not None or drive.miss_valid:
            return
        if model.probes[0] is None or model.probes[1] is None or len(model.skid) < 2:
            return
        refill = model.outputs().refill
        entry = model.entries[model.skid[0].id]
        if refill is None or refill.beat != 0 or entry.demand or model.skid[1].id != model.skid[0].id:
            return
        if refill.line in cache.tags or refill.line in cache.outstanding:
            return
        cache.miss = refill.line
        cache.miss_since = harness.cycle + 1
        drive.miss_valid = True
        drive.miss_pline = refill.line
        drive.refill_ready = True


# Tests

@cocotb.test()
async def random_traffic(dut):
    """Fetch misses and prefetches with random backpressure, fills out of order."""
    harness, config = make_prefetch_bench(dut, small_cache())
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.counter_timing(("PF_PROBES", "DEMAND_MISSES", "PF_ISSUED"), 300)
    await harness.close(
        required("pf_probe", "mq_prefetch_open", "mq_demand_open", "mq_fill_out_of_order", "mq_refill_held", "mq_l2_request_held")
    )


@cocotb.test()
async def demand_meets_prefetch(dut):
    """A demand miss meets a prefetch of its line in the write stage, waiting, issued, filling and stale."""
    harness, config = make_prefetch_bench(dut, small_cache())
    knobs = harness.knobs
    await harness.power_on()
    limit = config["cycles"]

    # Slow L2 requests keep prefetches waiting
    await harness.run_until_cover(["mq_demand_merge_w"], limit, MergeInWriteScript())
    knobs.l2_ready_rate = 0.05
    await harness.run_until_cover(["mq_demand_merge_wait"], limit, DemandOnScript(State.WAIT))

    # Long latency keeps them issued
    knobs.l2_ready_rate = 1.0
    knobs.latency = (60, 90)
    await harness.run_until_cover(["mq_demand_merge_issued", "mq_demand_late"], limit, DemandOnScript(State.ISSUED))

    # A slow refill port keeps them filling
    knobs.latency = (20, 40)
    knobs.refill_ready_rate = 0.05
    await harness.run_until_cover(["mq_demand_merge_fill1"], limit, DemandOnScript(State.FILL1))
    await harness.run_until_cover(["mq_demand_merge_filled"], limit, DemandOnScript(State.FILLED))

    # Invalidations leave issued prefetches stale while fetch misses on their lines
    knobs.refill_ready_rate = 0.85
    steer = InvalidateWhen(lambda model: has_state(model, State.ISSUED, demand=False), spacing=60)
    await harness.run_until_cover(["mq_demand_skips_stale"], limit, steer)
    await harness.close()


@cocotb.test()
async def probe_races_install(dut):
    """A probe response meets the retiring entry of its line and is dropped."""
    harness, config = make_prefetch_bench(dut, small_cache(refill_ready_rate=1.0, probe_ready_rate=1.0))
    await harness.power_on()
    await harness.run_until_cover(["mq_prefetch_drop_retiring", "mq_prefetch_drop_filled"], config["cycles"])
    await harness.close()


@cocotb.test()
async def invalidation(dut):
    """Invalidations with lines waiting, issued, in the skid buffer, mid-way on the refill port,
    and while a demand miss waits with ready low."""
    harness, config = make_prefetch_bench(dut, small_cache())
    knobs = harness.knobs
    await harness.power_on()
    limit = config["cycles"]

    # Waiting prefetches, then issued lines
    knobs.l2_ready_rate = 0.1
    await harness.run_until_cover(
        ["mq_inval_frees_wait"], limit, InvalidateWhen(lambda model: has_state(model, State.WAIT, demand=False))
    )
    knobs.l2_ready_rate = 0.9
    await harness.run_until_cover(
        ["mq_inval_stales_issued", "mq_inval_request_held"], limit, InvalidateWhen(lambda model: model.request is not None)
    )

    # Beats held in the skid buffer, then a line mid-way on a slow refill port
    knobs.refill_ready_rate = 0.0
    await harness.run_until_cover(
        ["mq_inval_stales_skid", "mq_first_beat_withdrawn"], limit, InvalidateWhen(lambda model: len(model.skid) >= 2)
    )
    knobs.refill_ready_rate = 0.3
    await harness.run_until_cover(["mq_inval_waits_midline"], limit, InvalidateWhen(lambda model: model.midway, spacing=10))

    # A demand miss that waits for an entry behind a slow L2
    knobs.refill_ready_rate = 0.85
    knobs.l2_ready_rate = 0.02
    await harness.run_until_cover(["mq_inval_demand_waiting"], limit, InvalWhileWaitingScript())
    kept = InvalidateWhen(lambda model: has_state(model, State.WAIT, demand=True), spacing=20)
    await harness.run_until_cover(["mq_inval_keeps_demand"], limit, kept)
    knobs.l2_ready_rate = 0.8
    reissued = InvalidateWhen(lambda model: has_state(model, State.ISSUED, demand=True), spacing=50)
    await harness.run_until_cover(["mq_reissue"], limit, reissued)
    knobs.l2_ready_rate = 0.8
    await harness.run(400)
    await harness.close(required("mq_stale_beat_dropped"))


@cocotb.test()
async def pointers(dut):
    """A redirect moves the BPU pointer behind the prefetch pointer, and fetch passes it."""
    harness, config = make_prefetch_bench(dut, small_cache(), Knobs(replay_rate=0.02))
    knobs = harness.knobs
    await harness.power_on()
    limit = config["cycles"]
    await harness.run_until_cover(["pf_final_moved_back", "pf_final_behind_scan"], limit)

    # A large cache lets fetch run, and a slow probe port holds the scan back
    knobs.sets = 64
    knobs.probe_ready_rate = 0.02
    await harness.run_until_cover(["pf_fetch_passes_scan"], limit)
    knobs.probe_ready_rate = 0.8
    await harness.close()


@cocotb.test()
async def full_queue(dut):
    """The queue fills behind a stalled L2 with probes in flight and demand misses waiting."""
    harness, config = make_prefetch_bench(dut, small_cache(probe_ready_rate=1.0))
    knobs = harness.knobs
    await harness.power_on()
    await harness.run(700)
    knobs.l2_ready_rate = 0.0
    await harness.run_until_cover(["mq_full_probes_in_flight", "mq_demand_waits_for_entry"], 2000, NewMissScript())
    await harness.run(100)
    knobs.l2_ready_rate = 0.8
    await harness.run(config["cycles"] // 4)
    await harness.close(required("mq_demand_waits_for_results"))


@cocotb.test()
async def fill_errors(dut):
    """Error flags on demand and prefetch lines."""
    harness, config = make_prefetch_bench(dut, small_cache(error_rate=0.15))
    await harness.power_on()
    await harness.run_until_cover(["mq_error_demand_line", "mq_error_prefetch_line"], config["cycles"])
    await harness.run(200)
    await harness.close()


@cocotb.test()
async def protocol_errors(dut):
    """Fill beats with an unknown ID and after a last beat, and the ERR fields they set."""
    harness, config = make_prefetch_bench(dut, small_cache())
    await harness.power_on()
    await harness.run(config["cycles"] // 4)
    l2 = harness.bench.l2
    l2.inject_fault("orphan")
    await harness.run_until_cover(["mq_protocol_unknown_id"], 2000)
    first = l2.fault_log[0][2]
    l2.inject_fault("extra")
    await harness.run_until_cover(["mq_protocol_after_last"], 2000)

    # ERR keeps the first ID until it is cleared
    read = harness.apb.read(ERR_ADDR)
    await harness.wait_apb()
    fill_set = bool(read.rdata & ERR_FILL)
    fill_id = (read.rdata >> ERR_FILL_ID_SHIFT) & ERR_FILL_ID_MASK
    if not fill_set or fill_id != first:
        raise CheckFailure(f"{read}: expected ERR.FILL set with FILL_ID {first}")
    harness.apb.write(ERR_ADDR, ERR_FILL)
    again = harness.apb.read(ERR_ADDR)
    await harness.wait_apb()
    if again.rdata & ERR_FILL or (again.rdata >> ERR_FILL_ID_SHIFT) & ERR_FILL_ID_MASK != first:
        raise CheckFailure(f"{again}: expected ERR.FILL clear with FILL_ID {first} kept")
    dut._log.info("ERR.FILL set with ID %d and cleared", first)
    l2.inject_fault("orphan")
    await harness.run(config["cycles"] // 4)
    await harness.close()


@cocotb.test()
async def reset_traffic(dut):
    """Resets with fills outstanding, each followed by a demand miss in the first cycle out of reset."""
    harness, config = make_prefetch_bench(dut, small_cache(latency=(30, 60)))
    bench = harness.bench
    await harness.power_on()
    rng = random.Random(f"{config['seed']}:prefetch reset")
    for round_number in range(3):
        await harness.run(rng.randint(400, 900))
        await harness.run_until(
            lambda: has_state(harness.scoreboard.model, State.ISSUED) or has_state(harness.scoreboard.model, State.FILL1),
            3000,
            "line in flight to the L2",
        )
        await harness.assert_reset()
        await harness.run(rng.randint(0, 3))

        # Raise a demand miss that the cache presents from the release on
        cache = bench.icache
        line = 0x3000 + round_number
        cache.wanted.append(line)
        cache.waiting.add(line)
        await harness.release()
        await harness.run(600)
    await harness.run(config["cycles"] // 4)
    await harness.close(required("mq_reset_fills_outstanding", "mq_miss_first_cycle"))


@cocotb.test()
async def pf_enable(dut):
    """PF_EN cleared and set again under traffic."""
    harness, config = make_prefetch_bench(dut, small_cache(probe_ready_rate=1.0))
    await harness.power_on()
    rng = random.Random(f"{config['seed']}:pf_en")
    await harness.run(600)
    for _ in range(6):
        await harness.run_until(lambda: harness.scoreboard.model.inflight() > 0, 2000, "probe in flight")
        await harness.set_pf_en(False)
        await harness.run(rng.randint(1, 300))
        await harness.set_pf_en(True)
        await harness.run(rng.randint(50, 400))
    await harness.close(required("pf_en_cleared_in_flight", "pf_en_set_again"))


@cocotb.test()
async def backpressure(dut):
    """Heavy backpressure on the refill port and the L2 request channel."""
    harness, config = make_prefetch_bench(
        dut, small_cache(refill_ready_rate=0.25, l2_ready_rate=0.2, probe_ready_rate=0.5, beat_gap_rate=0.4)
    )
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.close(required("mq_refill_held", "mq_skid_full", "mq_l2_request_held"))


@cocotb.test()
async def line_cross(dut):
    """Blocks that end with a 4-byte jump in the last halfword of a line probe the next line too."""
    harness, config = make_prefetch_bench(dut, small_cache())
    await harness.power_on()
    await harness.run_until_cover(["pf_line_b"], config["cycles"])

    # Add invalidations, which empty the filter
    harness.knobs.inval_rate = 0.01
    await harness.run(config["cycles"] // 2)
    harness.knobs.inval_rate = 0.0
    count = harness.scoreboard.cover["pf_line_b"]
    dut._log.info("%d probes of a block's second line taken", count)
    await harness.close(required("pf_line_b", "mq_prefetch_open", "mq_inval_frees_wait"))


@cocotb.test()
async def no_translation(dut):
    """Probes of a page without a translation are counted and dropped, and fetch still misses there."""
    harness, config = make_prefetch_bench(dut, small_cache(probe_ready_rate=1.0))
    program = harness.bench.program
    pages = sorted({(pc >> LINE_SHIFT) // PAGE_LINES for pc in program.insts})
    dut._log.info("program pages %s", ", ".join(f"{page:#x}" for page in pages))

    # Take the translation of the main page away, then of every other page
    harness.knobs.untranslated_pages = {pages[0]}
    await harness.power_on()
    await harness.run_until_cover(["pf_no_xlate"], config["cycles"])
    await harness.run(config["cycles"] // 4)
    harness.knobs.untranslated_pages = set(pages[1::2])
    await harness.run(config["cycles"] // 4)
    harness.knobs.untranslated_pages = set()
    await harness.run(config["cycles"] // 4)
    await harness.close(required("pf_no_xlate", "mq_prefetch_open", "mq_demand_open"))


@cocotb.test()
async def protocol_unasked(dut):
    """A first beat for the request that still waits on the L2 request channel."""
    harness, config = make_prefetch_bench(dut, small_cache())
    await harness.power_on()
    await harness.run(config["cycles"] // 4)
    l2 = harness.bench.l2
    cover = harness.scoreboard.cover
    for _ in range(3):
        seen = cover["mq_protocol_unasked"]
        l2.inject_fault("unasked")
        await harness.run_until(
            lambda seen=seen: cover["mq_protocol_unasked"] > seen, 2000, "beat for a request not yet taken"
        )
        await harness.run(200)
    first = l2.fault_log[0][2]

    # ERR keeps the first ID until it is cleared
    read = harness.apb.read(ERR_ADDR)
    await harness.wait_apb()
    fill_id = (read.rdata >> ERR_FILL_ID_SHIFT) & ERR_FILL_ID_MASK
    if not read.rdata & ERR_FILL or fill_id != first:
        raise CheckFailure(f"{read}: expected ERR.FILL set with FILL_ID {first}")
    harness.apb.write(ERR_ADDR, ERR_FILL)
    again = harness.apb.read(ERR_ADDR)
    await harness.wait_apb()
    if again.rdata & ERR_FILL:
        raise CheckFailure(f"{again}: expected ERR.FILL clear after its write")
    dut._log.info("ERR.FILL set with ID %d by a beat for a request not yet taken, and cleared", first)
    await harness.run(config["cycles"] // 4)
    await harness.close()


# Cases of the design review

@cocotb.test()
async def review_p1(dut):
    """Demand misses survive invalidations while waiting and issued, and stale demand lines issue again."""
    harness, config = make_prefetch_bench(dut, small_cache(latency=(30, 50)))
    knobs = harness.knobs
    await harness.power_on()
    knobs.l2_ready_rate = 0.05
    kept = InvalidateWhen(lambda model: has_state(model, State.WAIT, demand=True), spacing=50)
    await harness.run_until_cover(["mq_inval_keeps_demand"], config["cycles"], kept)
    knobs.l2_ready_rate = 0.8
    reissued = InvalidateWhen(lambda model: has_state(model, State.ISSUED, demand=True), spacing=50)
    await harness.run_until_cover(["mq_reissue"], config["cycles"], reissued)
    await harness.run(400)
    await harness.close()


@cocotb.test()
async def review_p2(dut):
    """Both beats of a prefetched line in the skid buffer when an invalidation is taken."""
    harness, config = make_prefetch_bench(dut, small_cache())
    knobs = harness.knobs
    await harness.power_on()
    await harness.run(500)
    knobs.refill_ready_rate = 0.0

    def steer(current):
        model = current.scoreboard.model
        cache = current.memory.cache
        head = model.entries[model.skid[0].id] if model.skid else None

        # Hold prefetch lines in the skid buffer, pass demand lines on
        knobs.refill_ready_rate = 0.85 if head is None or head.demand or cache.inval_pending else 0.0
        if head is not None and not head.demand and len(model.skid) == 2 and not cache.inval_pending:
            cache.invalidate()

    await harness.run_until_cover(["mq_inval_stales_skid", "mq_stale_beat_dropped"], config["cycles"], steer)
    knobs.refill_ready_rate = 0.85
    await harness.run(300)
    await harness.close()


@cocotb.test()
async def review_p3(dut):
    """A probe result in the write stage meets a demand miss for its line, and a redirect meets a merge."""
    harness, config = make_prefetch_bench(dut, small_cache(probe_ready_rate=1.0), Knobs(replay_rate=0.02))
    await harness.power_on()
    knobs = harness.knobs
    await harness.run_until_cover(["mq_demand_merge_w"], config["cycles"], MergeInWriteScript())
    knobs.l2_ready_rate = 0.1
    await harness.run_until_cover(["mq_release_spares_merge"], config["cycles"], ReleaseMergeScript())
    knobs.l2_ready_rate = 0.8
    await harness.run(300)
    await harness.close()


@cocotb.test()
async def review_p4(dut):
    """A reset while the L2 holds fills, then new requests reuse the IDs."""
    harness, config = make_prefetch_bench(dut, small_cache(latency=(40, 80)))
    await harness.power_on()
    for _ in range(2):
        await harness.run(500)
        await harness.run_until(
            lambda: sum(entry.state == State.ISSUED for entry in harness.scoreboard.model.entries) >= 2,
            3000,
            "two lines in flight",
        )
        await harness.assert_reset()
        await harness.release()
        await harness.run(800)
    await harness.close(required("mq_reset_fills_outstanding"))


@cocotb.test()
async def review_p5(dut):
    """Demand misses wait at most three cycles for probe responses."""
    harness, config = make_prefetch_bench(dut, small_cache(probe_ready_rate=1.0))
    await harness.power_on()
    await harness.run_until_cover(["mq_demand_waits_for_results"], config["cycles"])
    await harness.run(config["cycles"] // 2)
    wait = harness.scoreboard.stats["response_wait_max"]
    dut._log.info("longest wait of a demand miss for probe responses: %d cycles", wait)
    await harness.close()


# Cases from the model checking of the miss queue

@cocotb.test()
async def murphi_stale_merge(dut):
    """A probe result meets a demand merge into an entry that an invalidation has just made stale."""
    harness, config = make_prefetch_bench(dut, small_cache(latency=(40, 70), probe_ready_rate=1.0))
    await harness.power_on()
    await harness.run(400)
    await harness.run_until_cover(["mq_prefetch_meets_w_merge", "mq_reissue"], config["cycles"], StaleMergeScript())
    await harness.run(300)
    await harness.close()


@cocotb.test()
async def murphi_reissue_error(dut):
    """A stale demand line with an error is requested again and opens its retiring window."""
    harness, config = make_prefetch_bench(dut, small_cache(latency=(30, 50), probe_ready_rate=1.0))
    await harness.power_on()
    await harness.run(400)
    await harness.run_until_cover(["mq_retiring_after_reissue"], config["cycles"], ReissueErrorScript())
    harness.knobs.error_rate = 0.0
    await harness.run(300)
    await harness.close()


@cocotb.test()
async def murphi_miss_withdrawn(dut):
    """A demand miss waits while the last beat of its line is presented, and the cache withdraws it."""
    harness, config = make_prefetch_bench(dut, small_cache(probe_ready_rate=1.0))
    knobs = harness.knobs
    await harness.power_on()
    await harness.run(400)
    await harness.run_until_cover(["mq_miss_withdrawn"], config["cycles"], WithdrawScript())
    await harness.run(300)
    await harness.close()


# Short mixed run, also the netlist run of make gate-test

def counted_names():
    """Counters 24 to 33 named in TOP_COUNTED, which the run must reach."""
    names = [name for name in os.environ.get("TOP_COUNTED", "").split(",") if name]
    unknown = [name for name in names if name not in PF_COUNTERS]
    if unknown:
        raise CheckFailure(f"TOP_COUNTED names counters that are not 24 to 33: {', '.join(unknown)}")
    return names


def issued_prefetch(model):
    """A prefetch line requested from the L2 and not yet filled."""
    return any(
        entry.state == State.ISSUED and entry.requested and not entry.demand and not entry.stale
        for entry in model.entries
    )


@cocotb.test()
async def mixed_traffic(dut):
    """Demand misses, prefetches, fills out of order and an invalidation with a prefetch in flight, in a short run."""
    harness, config = make_prefetch_bench(dut, small_cache())
    counted = counted_names()
    budget = config["cycles"]
    cover = harness.scoreboard.cover
    await harness.power_on()

    # Run until fetch misses, prefetches issue and fills return out of order
    await harness.run_until_cover(
        ["pf_probe", "mq_demand_open", "mq_prefetch_open", "mq_fill_out_of_order"], budget - harness.cycle
    )
    model = harness.scoreboard.model
    await harness.run_until(lambda: model.totals["PF_ISSUED"] > 0, budget - harness.cycle, "prefetch issued")

    # Invalidate while a prefetch is out at the L2, then see its beats dropped
    await harness.run_until_cover(["mq_inval_stales_issued"], budget - harness.cycle, InvalidateWhen(issued_prefetch))
    await harness.run_until_cover(["mq_stale_beat_dropped"], budget - harness.cycle)

    # Hold requests back and invalidate with prefetches waiting
    knobs = harness.knobs
    knobs.l2_ready_rate = 0.1
    waiting = InvalidateWhen(lambda model: has_state(model, State.WAIT, demand=False))
    await harness.run_until_cover(["mq_inval_frees_wait"], budget - harness.cycle, waiting)
    knobs.l2_ready_rate = 0.8

    # Add random invalidations, so fetch misses again behind them
    knobs.inval_rate = 0.01
    await harness.run(400)
    knobs.inval_rate = 0.0

    # Read the counters under traffic, then at rest, and drain
    await harness.counter_timing(("PF_PROBES", "DEMAND_MISSES", "PF_ISSUED", "STALE_DROPS"), 120)
    await harness.close(
        required(
            "pf_probe",
            "mq_prefetch_open",
            "mq_demand_open",
            "mq_fill_out_of_order",
            "mq_inval",
            "mq_inval_stales_issued",
            "mq_inval_frees_wait",
            "mq_stale_beat_dropped",
            "mq_counter_timing_checked",
            "mq_counters_checked",
        )
    )
    idle = [name for name in counted if not model.totals[name]]
    if idle:
        raise CheckFailure(f"counters that the run must reach stayed at zero in the model: {', '.join(idle)}")
    dut._log.info(
        "mixed_traffic took %d cycles (budget %d); invalidations %d", harness.cycle, budget, cover["mq_inval"]
    )
    if harness.cycle > budget:
        raise CheckFailure(f"run took {harness.cycle} cycles, more than its budget of {budget}")


# Cases run again with the memory and backend settings of a long run

def soak_settings(name):
    """Settings in the JSON object of an environment variable, lists read as ranges."""
    try:
        values = json.loads(os.environ.get(name, "") or "{}")
    except json.JSONDecodeError as error:
        raise CheckFailure(f"{name} is not a JSON object: {error}") from None
    return {key: tuple(value) if isinstance(value, list) else value for key, value in values.items()}


@cocotb.test()
async def soak_case(dut):
    """The prefetch case named in TOP_SOAK_CASE, with TOP_SOAK_MEMORY and TOP_SOAK_BACKEND over its own settings."""
    name = os.environ.get("TOP_SOAK_CASE", "")
    case = globals().get(name)
    if name == "soak_case" or not hasattr(case, "func"):
        raise CheckFailure(f"TOP_SOAK_CASE names no prefetch case: {name!r}")
    memory = soak_settings("TOP_SOAK_MEMORY")
    backend = soak_settings("TOP_SOAK_BACKEND")
    unknown = [key for key in memory if key not in MemoryKnobs.__dataclass_fields__]
    unknown += [key for key in backend if key not in Knobs.__dataclass_fields__]
    if unknown:
        raise CheckFailure(f"unknown memory or backend settings: {', '.join(unknown)}")
    plain_cache, plain_bench = small_cache, make_prefetch_bench

    # Give the row's settings the last word, over those of the case
    def soak_cache(**changes):
        return MemoryKnobs(**{**SMALL_CACHE, **changes, **memory})

    def soak_bench(dut, memory_knobs, knobs=None):
        knobs = knobs or Knobs()
        for key, value in backend.items():
            setattr(knobs, key, value)
        dut._log.info("%s with memory settings %s and backend settings %s", name, memory, backend)
        return plain_bench(dut, memory_knobs, knobs)

    globals().update(small_cache=soak_cache, make_prefetch_bench=soak_bench)
    try:
        await case.func(dut)
    finally:
        globals().update(small_cache=plain_cache, make_prefetch_bench=plain_bench)
