# Reference model ordered by the observation points

from collections import Counter, deque

from model import FTQ_IDX_MASK, BimWrite, BtbWrite, CfiKind, ModelError, Predictor, bim_row, btb_set
from model.history import TAGE_HIST_LENGTHS, Folds
from model.itp import INDIRECT_KINDS, LONGEST, NO_TABLE, ItpWrite, indirect_slot, trains as itp_trains
from model.ras import RAS_DEPTH, RasOp, pushes, return_address
from model.tage import BASE, TageWrite

# Blocks between a call and its return that count as far apart
LONG_CALL_BLOCKS = 128

# Return-stack depth that counts as the middle of a recursion
DEEP_STACK = 8

# Table events that a commit raises, by the update stage that pulses them
COMMIT_EVENT_STAGES = {
    "btb_alloc": 2,
    "tage_alloc": 2,
    "tage_alloc_fail": 2,
    "tage_useful_reset": 2,
    "loop_alloc": 3,
    "itp_alloc": 2,
    "itp_alloc_fail": 2,
    "itp_useful_reset": 2,
}


class Mismatch(AssertionError):
    pass


class Scoreboard:
    """Keeps the model's reads and writes in the order the trace reports.

    Within one cycle the model runs the stages in the design's order: the
    loop and return-stack restore of a redirect taken in the cycle before,
    the s2 update of the block in s2, the s1 reads of the block in s1, the
    u2 training of a commit, and last the u3 memory writes, which reads from
    the next cycle on see. A table flush comes after all of these in the
    first cycle of its sweep.
    """

    def __init__(self, log):
        self.log = log
        self.model = Predictor()
        self.pending = deque()
        self.restores = deque()
        self.finals = {}
        self.next_start = None
        self.blocks = 0
        self.cover = Counter()
        self.archive = Counter()
        self.written = {}
        self.push_seq = {}
        self.final_seq = 0
        self.push_kind = {}
        self.expected_events = {}

    def reset(self):
        self.archive.update(self._model_events())
        self.expected_events.clear()
        self.model.reset()
        self.pending.clear()
        self.restores.clear()
        self.finals.clear()
        self.written.clear()
        self.push_seq.clear()
        self.push_kind.clear()
        self.next_start = None

    def start(self, redirect):
        self.model.start(redirect)
        self.finals.clear()
        self.next_start = redirect.target

    # Cycle order

    def begin_cycle(self, cycle):
        while self.restores and self.restores[0][0] <= cycle:
            _, restore = self.restores.popleft()
            self._restore(restore)

    def _restore(self, restore):
        loop = self.model.loop
        ras = self.model.ras
        counts = list(loop.spec_counts)
        top = (ras.count, ras.read())
        self.model.restore(restore)
        if counts != loop.spec_counts:
            self.cover["loop_wrong_path_undone"] += 1
        if top != (ras.count, ras.read()):
            self.cover["ras_wrong_path_undone"] += 1
        if any(outcome is not None for outcome in restore.loop_outcomes):
            self.cover["loop_restore_applies_outcome"] += 1

    # Stage s2: speculative state takes the block's final prediction

    def s2(self, cycle, block):
        lookup = block.lookup
        count = self.model.ras.count
        self.model.speculate(block.seq & FTQ_IDX_MASK, lookup)
        if lookup.ras_op == RasOp.PUSH and count == RAS_DEPTH:
            self.cover["ras_overflow"] += 1

    # Stage s1: every read of the block, memories as they were in s0

    def s1(self, cycle, block):
        read_cycle = cycle - 1
        self._apply_writes_before(read_cycle)
        if self.next_start is None:
            raise Mismatch(f"cycle {cycle}: block in s1 before the start")
        lookup = self.model.lookup(self.next_start, block.enables)
        self._count_meetings(read_cycle, lookup, block.first)
        block.lookup = lookup
        self.next_start = lookup.final.pred.next_pc
        return lookup

    def ras_state(self):
        """(count, top address) of the model's speculative return stack."""
        ras = self.model.ras
        read = ras.read()
        return ras.count, read.address if read.valid else None

    # Stage s3: the block's record against the model

    def s3(self, cycle, idx, seen, seen_obs, block):
        lookup = block.lookup
        if lookup is None or not lookup.speculated:
            raise Mismatch(f"cycle {cycle}: s3 write of entry {idx} that the model did not see in s1 and s2")
        expected = lookup.final
        want = expected.fields()
        got = seen.fields()
        want_obs = lookup.observed.fields()
        got_obs = seen_obs.fields()
        wrong = [name for name in want if want[name] != got[name]]
        wrong_obs = [name for name in want_obs if want_obs[name] != got_obs[name]]
        if wrong or wrong_obs:
            lines = [f"cycle {cycle}: entry {idx} (start {expected.start_pc << 1:#x}) differs from the model"]
            for name in want:
                marker = "  <--" if name in wrong else ""
                lines.append(f"    {name:12s} model {want[name]:#x}  seen {got[name]:#x}{marker}")
            for name in want_obs:
                marker = "  <--" if name in wrong_obs else ""
                lines.append(f"    {name:12s} model {want_obs[name]:#x}  seen {got_obs[name]:#x}{marker}")
            raise Mismatch("\n".join(lines))
        self.model.write_final(idx, expected, lookup.meta, lookup)
        self.finals[idx] = expected
        self.blocks += 1
        self.final_seq += 1
        self._expect_event(cycle, "block")
        if lookup.underflow:
            self._expect_event(cycle, "ras_underflow")
        loop_overrides = sum(int(bool(used)) for used in lookup.observed.loop_used)
        if loop_overrides:
            self._expect_event(cycle, "loop_override", loop_overrides)
        if lookup.itp_provided:
            self._expect_event(cycle, "itp_provided")
        self._count(expected, lookup, block)
        self._count_itp(expected, lookup)
        self._count_enables(expected, lookup, block)
        return expected

    def _count_enables(self, final, lookup, block):
        """Blocks predicted with a part off, and what the part would have changed."""
        for part in block.enables.off():
            self.cover[f"{part}_off_block"] += 1
        for name in lookup.masked:
            self.cover[f"{name}_masked"] += 1

    def _count(self, final, lookup, block):
        valid = final.slot_valid
        if valid[0] and valid[1]:
            self.cover["two_slots"] += 1
        if valid[1] and final.pred.end_offset == final.slot_offset[1] and not final.pred.taken:
            self.cover["cut_block"] += 1
        if final.pred.taken and valid[1] and final.pred.end_offset == final.slot_offset[1]:
            self.cover["slot1_taken"] += 1
        if final.pred.hist_count == 2:
            self.cover["two_history_bits"] += 1
        for slot in range(2):
            if valid[slot]:
                self.cover[f"slot_kind_{CfiKind(final.slot_kind[slot]).name.lower()}"] += 1

        # Direction sources
        meta = lookup.meta
        for slot in range(2):
            if not valid[slot] or final.slot_kind[slot] != CfiKind.COND:
                continue
            info = meta.tage.slots[slot]
            if lookup.observed.loop_used[slot]:
                self.cover["loop_override"] += 1
                if lookup.loop.slots[slot].taken != info.tage_taken:
                    self.cover["loop_override_differs"] += 1
            if info.provider != BASE:
                self.cover["tage_provider_tagged"] += 1
                if info.tage_taken != info.provider_taken:
                    self.cover["tage_alt_used"] += 1

        # A busy history window that folds to zero at one width of a table only
        tables = Folds.unpack(lookup.observed.folds).tables
        for length, table in zip(TAGE_HIST_LENGTHS, tables):
            values = (table.idx, table.tag, table.tag_short)
            ones = bin(meta.history & ((1 << length) - 1)).count("1")
            if length >= 30 and ones >= 8 and 0 in values and any(values):
                self.cover["fold_zero_at_one_width"] += 1
                break

        # Return stack
        taken_slot = next((slot for slot in range(2) if valid[slot] and final.slot_taken[slot]), None)
        if taken_slot is not None:
            kind = final.slot_kind[taken_slot]
            if kind in (CfiKind.RET, CfiKind.POP_PUSH):
                if lookup.observed.ras_valid:
                    self.cover["ras_return_predicted"] += 1
                    pushed = self.push_seq.get(lookup.observed.ras_top)
                    if pushed is not None and self.final_seq - pushed > LONG_CALL_BLOCKS:
                        self.cover["ras_long_call"] += 1
                else:
                    self.cover["ras_return_btb_target"] += 1
                if kind == CfiKind.POP_PUSH and lookup.observed.ras_valid:
                    self.cover["ras_pop_push"] += 1
                if lookup.observed.ras_valid and self.push_kind.get(lookup.observed.ras_top) == CfiKind.ICALL:
                    self.cover["ras_return_after_icall"] += 1
            if lookup.ras_op in (RasOp.PUSH, RasOp.POP_PUSH):
                address = return_address(final.start_pc, final.slot_offset[taken_slot], meta.slots[taken_slot].rvc)
                self.push_seq[address] = self.final_seq
                self.push_kind[address] = kind

    def _count_itp(self, final, lookup):
        """Where the target of a block that ends with its indirect slot came from."""
        indirect = indirect_slot(lookup.meta.slots)
        if indirect is None or not lookup.meta.enables.itp:
            return
        ends = final.pred.taken and final.pred.end_offset == final.slot_offset[indirect]
        if not ends:
            return
        meta = lookup.itp.meta
        kind = CfiKind(final.slot_kind[indirect]).name.lower()
        if not lookup.itp.hit:
            self.cover["itp_weak_provider_btb" if meta.provider != NO_TABLE else "itp_btb_fallback"] += 1
            return
        self.cover[f"itp_provided_{kind}"] += 1
        if meta.provider_conf > 0:
            self.cover[f"itp_provider_t{meta.provider}"] += 1
        else:
            self.cover[f"itp_alt_t{meta.alt}"] += 1

    @staticmethod
    def _rows(write):
        if isinstance(write, BtbWrite):
            return [("btb", write.set)]
        if isinstance(write, BimWrite):
            return [("bim", write.row)]
        if isinstance(write, TageWrite):
            return [(f"tage{write.table + 1}", write.row)]
        if isinstance(write, ItpWrite):
            return [(f"itp{write.table + 1}", write.row)]
        return []

    def _count_meetings(self, read_cycle, lookup, first):
        """Reads of a row in the cycle of its write, or the cycle after."""
        start_pc = lookup.final.start_pc
        rows = {("btb", btb_set(start_pc)), ("bim", bim_row(start_pc))}
        rows |= {(f"tage{table + 1}", row) for table, (row, _) in enumerate(lookup.tage_rows)}
        rows |= {(f"itp{table + 1}", row) for table, (row, _) in enumerate(lookup.itp_rows)}
        for row in rows:
            if self.written.get(row) == read_cycle - 1:
                self.cover["read_after_write_same_row"] += 1
                if first:
                    self.cover["redirect_meets_commit_row"] += 1
                if row[0].startswith("tage"):
                    self.cover["tage_read_after_write"] += 1
                if row[0].startswith("itp"):
                    self.cover["itp_read_after_write"] += 1
                    if first:
                        self.cover["redirect_meets_commit_itp_row"] += 1
        for cycle, writes in self.pending:
            if cycle != read_cycle:
                continue
            touched = {row for write in writes for row in self._rows(write)}
            if touched & rows:
                self.cover["read_meets_write_same_row"] += 1
                if first:
                    self.cover["redirect_meets_commit_row"] += 1
                if any(row[0].startswith("tage") for row in touched & rows):
                    self.cover["tage_read_meets_write"] += 1
                if any(row[0].startswith("itp") for row in touched & rows):
                    self.cover["itp_read_meets_write"] += 1
                    if first:
                        self.cover["redirect_meets_commit_itp_row"] += 1

    def final(self, idx):
        return self.finals.get(idx)

    # Redirects and commits

    def redirect(self, cycle, redirect):
        ras = self.model.ras
        try:
            effect, restore = self.model.redirect(redirect)
        except ModelError as error:
            raise Mismatch(str(error)) from None
        if effect.voids:
            self.finals.pop(redirect.idx, None)
        self.next_start = redirect.target
        self.restores.append((cycle + 1, restore))

        # Wrong-path return-stack operations that the restore undoes
        if redirect.idx in ras.live:
            younger = ras.live[ras.live.index(redirect.idx) + 1:]
            for idx in younger:
                if pushes(ras.ops.get(idx, RasOp.NONE)):
                    self.cover["ras_wrong_path_push"] += 1
                    break
        return effect

    def start_offset(self, idx):
        entry = self.model.entry(idx)
        return None if entry is None else entry.final.start_pc & 0xF

    def commit(self, cycle, commit, train=True):
        try:
            result = self.model.commit_entry(commit, train)
        except ModelError as error:
            raise Mismatch(f"cycle {cycle}: {error}") from None
        self.finals.pop(commit.idx, None)
        self.pending.append([None, result.writes])
        if commit.taken_cfi.valid and commit.taken_cfi.kind in (CfiKind.RET, CfiKind.POP_PUSH):
            self.cover["ras_commit_pop"] += 1
        for name, value in result.events.items():
            if value:
                self._expect_event(cycle + COMMIT_EVENT_STAGES[name] - 2, name, value)
        self._count_training(result)
        self._count_itp_training(result, commit)
        self._count_skipped_training(result, commit)
        if result.events["tage_useful_reset"]:
            self.cover["tage_useful_reset"] += 1
        if result.events["tage_alloc_fail"]:
            self.cover["tage_alloc_fail"] += 1
        if result.events["tage_alloc"]:
            self.cover["tage_alloc"] += 1
        if result.events["loop_alloc"]:
            self.cover["loop_alloc"] += 1
        for name in ("itp_alloc", "itp_alloc_fail", "itp_useful_reset"):
            if result.events[name]:
                self.cover[name] += 1
        if result.events["itp_alloc"] and result.events["tage_alloc"]:
            self.cover["tage_and_itp_alloc"] += 1
        if result.events["itp_alloc"] and not result.meta.enables.tage:
            self.cover["itp_alloc_tage_off"] += 1

    def _count_itp_training(self, result, commit):
        """ITP training outcomes of a commit, from the meta read at prediction."""
        meta = result.meta
        cfi = commit.taken_cfi
        if not result.trained or not itp_trains(meta.enables.itp, meta.slots, cfi):
            return
        itp = meta.itp
        target = cfi.target
        wrong = itp.predicted_target != target
        if itp.provider != NO_TABLE and itp.provider_target != target and itp.provider_conf == 0:
            self.cover["itp_target_replaced"] += 1
        if itp.provider == LONGEST and wrong:
            self.cover["itp_longest_miss"] += 1
        if itp.provider != NO_TABLE and itp.provider_conf == 0 and itp.alt != NO_TABLE:
            if itp.alt_target != itp.provider_target and target != itp.provider_target:
                self.cover["itp_weak_provider_alt_wrong" if wrong else "itp_weak_provider_alt_right"] += 1
        hit = itp.provider != NO_TABLE and (itp.provider_conf > 0 or itp.alt != NO_TABLE)
        btb_target = meta.slots[indirect_slot(meta.slots)].target
        if hit and not wrong and btb_target != target:
            self.cover["itp_beats_btb"] += 1

    def _count_skipped_training(self, result, commit):
        """Commits whose training a disabled part or a table flush held back."""
        enables = result.meta.enables
        trains = any(outcome is not None for outcome in result.outcomes)
        if not result.trained:
            self.cover["flush_commit_untrained"] += 1
            if commit.taken_cfi.valid and commit.taken_cfi.kind in INDIRECT_KINDS:
                self.cover["flush_commit_untrained_indirect"] += 1
            return
        if trains and not enables.tage:
            self.cover["tage_off_commit_trains_base"] += 1
        if trains and not enables.loop:
            self.cover["loop_off_commit"] += 1
        if not enables.itp and itp_trains(True, result.meta.slots, commit.taken_cfi):
            self.cover["itp_off_commit"] += 1
        cfi = commit.taken_cfi
        if not enables.ras and cfi.valid and cfi.kind in (CfiKind.CALL, CfiKind.ICALL, CfiKind.RET, CfiKind.POP_PUSH):
            self.cover["ras_off_commit"] += 1

    def _count_training(self, result):
        meta = result.meta
        for slot, outcome in enumerate(result.outcomes):
            if outcome is None:
                continue
            info = meta.tage.slots[slot]
            base_taken = meta.bim_ctrs[meta.slots[slot].offset] >= 2
            if info.provider != BASE and info.provider_taken == outcome and base_taken != outcome:
                self.cover["tage_beats_base"] += 1
            if meta.loop.used[slot] and meta.loop.taken[slot] == outcome and info.tage_taken != outcome:
                self.cover["loop_beats_tage"] += 1

    def memory_write(self, cycle):
        for item in self.pending:
            if item[0] is None:
                item[0] = cycle
                return
        raise Mismatch(f"cycle {cycle}: memory write with no commit decided")

    def _apply_writes_before(self, cycle):
        while self.pending and self.pending[0][0] is not None and self.pending[0][0] < cycle:
            written, writes = self.pending.popleft()
            for write in writes:
                self.model.apply(write)
                for row in self._rows(write):
                    self.written[row] = written

    # Table events, one pulse per commit or block at the stage that raises it

    def _expect_event(self, cycle, name, count=1):
        self.expected_events.setdefault(cycle, Counter())[name] += count

    def take_events(self, cycle):
        """Counts of the events that the model expects in this cycle."""
        return self.expected_events.pop(cycle, Counter())

    def pending_events(self):
        return {cycle: dict(names) for cycle, names in self.expected_events.items()}

    # Table flush, applied after the s1 reads and the u2 training of its first cycle

    def flush(self, cycle):
        for item in self.pending:
            item[1] = []
        self.written.clear()
        self.model.flush()
        self.log.info("cycle %d: tables flushed in the model", cycle)

    # Dropped transfers

    def drop_redirect(self, redirect):
        self.model.drop_redirect(redirect)

    def drop_commit(self, commit):
        self.model.drop_commit(commit)

    # Coverage

    def _model_events(self):
        counts = Counter()
        for name, value in self.model.btb.events.items():
            counts[f"btb_{name}"] += value
        for name, value in self.model.bim.events.items():
            counts[f"bim_{name}"] += value
        for name, value in self.model.tage.events.items():
            counts[f"tage_model_{name}"] += value
        for name, value in self.model.loop.events.items():
            counts[f"loop_model_{name}"] += value
        for name, value in self.model.ras.events.items():
            counts[f"ras_model_{name}"] += value
        for name, value in self.model.itp.events.items():
            counts[f"itp_model_{name}"] += value
        return counts

    def events(self):
        counts = Counter(self.cover)
        counts.update(self.archive)
        counts.update(self._model_events())
        return counts
