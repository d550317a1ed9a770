# Reference model ordered by the observation points

from collections import Counter, deque

from model import BimWrite, BtbWrite, CfiKind, ModelError, Predictor, bim_row, btb_set


class Mismatch(AssertionError):
    pass


class Scoreboard:
    """Keeps the model's table reads and writes in the order the trace reports."""

    def __init__(self, log):
        self.log = log
        self.model = Predictor()
        self.pending = deque()
        self.finals = {}
        self.next_start = None
        self.blocks = 0
        self.cover = Counter()
        self.archive = Counter()
        self.written = {}

    def reset(self):
        self.archive.update(self._model_events())
        self.model.reset()
        self.pending.clear()
        self.finals.clear()
        self.written.clear()
        self.next_start = None

    def start(self, target):
        self.model.start()
        self.finals.clear()
        self.next_start = target

    # Final prediction at s3, tables as read at s0

    def s3(self, cycle, idx, seen):
        read_cycle = cycle - 3
        self._apply_writes_before(read_cycle)
        if self.next_start is None:
            raise Mismatch(f"cycle {cycle}: s3 write of entry {idx} before the start")
        self._count_meetings(read_cycle, self.next_start)
        expected, meta = self.model.predict(self.next_start)
        want = expected.fields()
        got = seen.fields()
        wrong = [name for name in want if want[name] != got[name]]
        if wrong:
            lines = [f"cycle {cycle}: final prediction of entry {idx} differs from the model"]
            for name in want:
                marker = "  <--" if name in wrong else ""
                lines.append(f"    {name:12s} model {want[name]:#x}  seen {got[name]:#x}{marker}")
            raise Mismatch("\n".join(lines))
        self.model.write_final(idx, expected, meta)
        self.finals[idx] = expected
        self.next_start = expected.pred.next_pc
        self.blocks += 1
        self._count(expected)
        return expected

    def _count(self, final):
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

    @staticmethod
    def _rows(write):
        if isinstance(write, BtbWrite):
            return ("btb", write.set)
        if isinstance(write, BimWrite):
            return ("bim", write.row)
        return None

    def _count_meetings(self, read_cycle, start_pc):
        """Reads of a row in the cycle of its write, or the cycle after."""
        rows = (("btb", btb_set(start_pc)), ("bim", bim_row(start_pc)))
        for row in rows:
            if self.written.get(row) == read_cycle - 1:
                self.cover["read_after_write_same_row"] += 1
        for cycle, writes in self.pending:
            if cycle == read_cycle and any(self._rows(write) in rows for write in writes):
                self.cover["read_meets_write_same_row"] += 1

    def final(self, idx):
        return self.finals.get(idx)

    # Redirects and commits

    def redirect(self, redirect):
        try:
            effect = self.model.redirect(redirect)
        except ModelError as error:
            raise Mismatch(str(error)) from None
        if effect.voids:
            self.finals.pop(redirect.idx, None)
        self.next_start = redirect.target
        return effect

    def start_offset(self, idx):
        entry = self.model.entry(idx)
        return None if entry is None else entry.final.start_pc & 0xF

    def commit(self, cycle, commit):
        try:
            writes = self.model.commit(commit)
        except ModelError as error:
            raise Mismatch(f"cycle {cycle}: {error}") from None
        self.finals.pop(commit.idx, None)
        self.pending.append([None, writes])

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
                self.written[self._rows(write)] = written

    def _model_events(self):
        counts = Counter()
        for name, value in self.model.btb.events.items():
            counts[f"btb_{name}"] += value
        for name, value in self.model.bim.events.items():
            counts[f"bim_{name}"] += value
        return counts

    def events(self):
        counts = Counter(self.cover)
        counts.update(self.archive)
        counts.update(self._model_events())
        return counts
