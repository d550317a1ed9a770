"""Cycle reference of the fetch target queue and the front of the update pipeline."""

from dataclasses import dataclass, field

from ftq_types import (
    CFI_NONE,
    DEPTH,
    ERR_COMMIT,
    ERR_REDIRECT,
    FETCH_REQ,
    IDX_MASK,
    PTR_MASK,
    BLOCK_PRED,
    idx_distance,
    offset_of,
    ptr_distance,
)


class ModelError(Exception):
    """The stimulus broke a rule that a well-behaved neighbour keeps."""


class Entry:
    def __init__(self):
        self.start_pc = 0
        self.end_offset = 0
        self.taken = 0
        self.kind = CFI_NONE
        self.rvc = 0
        self.next_pc = 0
        self.written = False
        self.meta = None
        self.final = None

    def fields(self):
        return dict(
            start_pc=self.start_pc,
            end_offset=self.end_offset,
            taken=self.taken,
            kind=self.kind,
            rvc=self.rvc,
            next_pc=self.next_pc,
        )


@dataclass
class CycleInputs:
    rst_n: int = 1
    sweep_busy: int = 0
    req_ready: int = 0
    redirect_valid: int = 0
    redirect: dict = None
    commit_valid: int = 0
    commit: dict = None
    s0_fire: int = 0
    s1: dict = None
    s2: dict = None
    s3: dict = None


@dataclass
class Expect:
    ready: int = 0
    restart: int = None
    req: int = None
    req_may_drop: bool = False
    req_alts: list = field(default_factory=list)
    req_void_from: int = None
    flush: int = None
    check_room: bool = False
    room: int = 0
    room_last: int = 0
    bpu_idx: int = 0
    u1: dict = None
    u2: int = None
    u3: int = None
    errors: dict = field(default_factory=dict)
    redirect_class: str = None
    commit_class: str = None
    void: bool = False
    override: bool = False


def pack_request(idx, fields):
    return FETCH_REQ.pack(idx=idx, **fields)


def block_fields(start_pc, pred_word):
    pred = BLOCK_PRED.unpack(pred_word)
    return dict(
        start_pc=start_pc,
        end_offset=pred["end_offset"],
        taken=pred["taken"],
        kind=pred["kind"],
        rvc=pred["rvc"],
        next_pc=pred["next_pc"],
    )


class FtqModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.started = False
        self.bpu = 0
        self.fetch = 0
        self.commit = 0
        self.entries = [Entry() for _ in range(DEPTH)]
        self.flush = None
        self.u1 = None
        self.u2 = None
        self.u3 = None
        self.plan = None

    # Queue state
    def live(self):
        return ptr_distance(self.bpu, self.commit)

    def free(self):
        return DEPTH - self.live()

    def bpu_idx(self):
        return self.bpu & IDX_MASK

    def fetch_idx(self):
        return self.fetch & IDX_MASK

    def commit_idx(self):
        return self.commit & IDX_MASK

    def is_live(self, idx, commit_ptr=None):
        base = self.commit if commit_ptr is None else commit_ptr
        return idx_distance(idx, base) < ptr_distance(self.bpu, base)

    def ptr_of(self, idx, base):
        return (base + idx_distance(idx, base)) & PTR_MASK

    def entry(self, idx):
        return self.entries[idx & IDX_MASK]

    def presented(self, s1):
        if self.fetch == self.bpu:
            return None
        idx = self.fetch_idx()
        if s1 is not None and s1["idx"] == idx:
            return pack_request(idx, block_fields(s1["start_pc"], s1["pred"]))
        entry = self.entries[idx]
        if entry.written:
            return pack_request(idx, entry.fields())
        return None

    def is_void_redirect(self, redirect):
        if redirect["kind"] != CFI_NONE or not redirect["replay"]:
            return False
        start_offset = offset_of(self.entry(redirect["idx"]).start_pc)
        return bool(redirect["empty"]) or redirect["offset"] == start_offset

    def classify_commit(self, inp):
        """Return (legal, index reported as an error or None) for the commit of this cycle."""
        if not inp.commit_valid:
            return False, None
        legal = self.started and self.live() > 0 and inp.commit["idx"] == self.commit_idx()
        if legal:
            return True, None
        return False, inp.commit["idx"]

    def classify_redirect(self, inp, commit_legal):
        """Return 'start', 'legal', 'void' or 'illegal' for the redirect of this cycle."""
        if not inp.redirect_valid:
            return None
        if not self.started:
            return "start"
        commit_after = (self.commit + int(commit_legal)) & PTR_MASK
        if not self.is_live(inp.redirect["idx"], commit_after):
            return "illegal"
        return "void" if self.is_void_redirect(inp.redirect) else "legal"

    def evaluate(self, inp):
        """Expected outputs of this cycle, before the clock edge."""
        exp = Expect()
        if not inp.rst_n:
            self.plan = (inp, exp, False)
            return exp

        exp.ready = int(not inp.sweep_busy)
        exp.flush = self.flush
        exp.u2 = self.u2
        exp.u3 = self.u3
        exp.u1 = self.u1

        commit_legal = False
        if exp.ready:
            commit_legal, commit_error = self.classify_commit(inp)
            if commit_error is not None:
                exp.errors[ERR_COMMIT] = commit_error
            if inp.commit_valid:
                exp.commit_class = "legal" if commit_legal else "illegal"
            exp.redirect_class = self.classify_redirect(inp, commit_legal)
            if exp.redirect_class == "illegal":
                exp.errors[ERR_REDIRECT] = inp.redirect["idx"]
            if exp.redirect_class in ("start", "legal", "void"):
                exp.restart = inp.redirect["target"]
            exp.void = exp.redirect_class == "void"

        redirect_taken = exp.restart is not None
        exp.override = bool(
            not redirect_taken and inp.s2 is not None and inp.s2["mismatch"]
        )

        # Fetch request and the cycles in which it may be withdrawn
        exp.req = self.presented(inp.s1)
        if exp.redirect_class in ("legal", "void"):
            x = inp.redirect["idx"]
            exp.req_void_from = x if exp.void else (x + 1) & IDX_MASK
        elif exp.override:
            exp.req_void_from = inp.s2["idx"]
        exp.req_may_drop = exp.req_void_from is not None or exp.redirect_class == "illegal"

        # Pointer outputs matter only where s0 could fire
        exp.check_room = self.started and not redirect_taken and not exp.override
        exp.room = int(self.free() >= 2)
        exp.room_last = int(self.free() >= 1)
        exp.bpu_idx = self.bpu_idx()

        self.plan = (inp, exp, commit_legal)
        return exp

    def request_voided(self, idx, void_from):
        """True when a request for idx is voided by a flush naming void_from."""
        live = self.live()
        position = idx_distance(idx, self.commit)
        return idx_distance(void_from, self.commit) <= position < live

    def advance(self, req_taken):
        """Apply the clock edge. req_taken is the fetch handshake of the cycle."""
        inp, exp, commit_legal = self.plan
        self.plan = None
        if not inp.rst_n:
            self.reset()
            return

        # Update pipeline
        self.u3 = self.u2
        self.u2 = self.u1["idx"] if self.u1 is not None else None
        self.u1 = None
        self.flush = None

        if commit_legal:
            idx = inp.commit["idx"]
            entry = self.entries[idx]
            if entry.meta is None:
                raise ModelError(f"commit of entry {idx} that never reached s3")
            self.u1 = dict(
                idx=idx,
                cond_mask=inp.commit["cond_mask"],
                taken_cfi=inp.commit["taken_cfi"],
                end_offset=entry.end_offset,
                meta=entry.meta,
            )
            self.commit = (self.commit + 1) & PTR_MASK

        if exp.redirect_class == "start":
            if inp.s1 or inp.s2 or inp.s3 or inp.s0_fire:
                raise ModelError("prediction stages active in the cycle of the start")
            self.started = True
            self.bpu = 0
            self.fetch = 0
            self.commit = 0
            return

        if exp.redirect_class in ("legal", "void"):
            if inp.s1 or inp.s2 or inp.s3 or inp.s0_fire:
                raise ModelError("prediction stages active in the cycle of a restart")
            redirect = inp.redirect
            x = redirect["idx"]
            x_ptr = self.ptr_of(x, self.commit)
            if exp.void:
                self.bpu = x_ptr
                self.flush = x
            else:
                entry = self.entries[x]
                if redirect["kind"] == CFI_NONE and redirect["replay"]:
                    entry.end_offset = redirect["offset"] - 1
                else:
                    entry.end_offset = redirect["offset"]
                entry.taken = redirect["taken"] if redirect["kind"] != CFI_NONE else 0
                entry.kind = redirect["kind"] if entry.taken else CFI_NONE
                entry.rvc = redirect["rvc"] if entry.taken else 0
                entry.next_pc = redirect["target"]
                younger = (x_ptr + 1) & PTR_MASK != self.bpu
                self.bpu = (x_ptr + 1) & PTR_MASK
                self.flush = (x + 1) & IDX_MASK if younger else None
            self.fetch = self.bpu
            return

        # Training meta
        if inp.s3 is not None:
            self.entries[inp.s3["idx"]].meta = inp.s3["meta"]

        fetch_next = (self.fetch + int(req_taken)) & PTR_MASK

        if exp.override:
            if inp.s1 is not None or inp.s0_fire:
                raise ModelError("s0 or s1 active in the cycle of an override")
            i = inp.s2["idx"]
            entry = self.entries[i]
            entry.__dict__.update(block_fields(entry.start_pc, inp.s2["pred"]))
            entry.final = entry.fields()
            i_ptr = self.ptr_of(i, self.commit)
            self.bpu = (i_ptr + 1) & PTR_MASK
            if ptr_distance(fetch_next, self.commit) > ptr_distance(i_ptr, self.commit):
                fetch_next = i_ptr
            self.fetch = fetch_next
            self.flush = i
            return

        if inp.s2 is not None:
            entry = self.entries[inp.s2["idx"]]
            entry.__dict__.update(block_fields(entry.start_pc, inp.s2["pred"]))
            entry.final = entry.fields()

        if inp.s1 is not None:
            entry = self.entries[inp.s1["idx"]]
            entry.__dict__.update(block_fields(inp.s1["start_pc"], inp.s1["pred"]))
            entry.written = True

        if inp.s0_fire:
            if self.free() == 0:
                raise ModelError("s0 fired with the queue full")
            entry = self.entries[self.bpu_idx()]
            entry.written = False
            entry.meta = None
            entry.final = None
            self.bpu = (self.bpu + 1) & PTR_MASK

        self.fetch = fetch_next
        if ptr_distance(self.fetch, self.commit) > ptr_distance(self.bpu, self.commit):
            raise ModelError("fetch pointer passed the prediction pointer")
