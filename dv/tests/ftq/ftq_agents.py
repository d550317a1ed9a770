"""Neighbours of the queue: a well-behaved predictor, the fetch unit and the backend."""

from ftq_types import (
    BLOCK_PRED,
    CFI,
    CFI_COND,
    CFI_KINDS,
    CFI_NONE,
    DEPTH,
    FETCH_REQ,
    FINAL_PRED,
    HIST_BITS,
    IDX_MASK,
    LAST_OFFSET,
    PC_WIDTH,
    TAKEN_KINDS,
    idx_distance,
    next_chunk_pc,
    offset_of,
)
from ftq_model import ModelError

MIN_AGE = 4


def random_pc(rng):
    return rng.getrandbits(PC_WIDTH)


def random_hist(rng):
    count = rng.randint(0, 2)
    bits = rng.getrandbits(count) if count else 0
    return HIST_BITS.pack(count=count, bits=bits)


class Block:
    def __init__(self, idx, start_pc, guess, final, override, final_pred, meta):
        self.idx = idx
        self.start_pc = start_pc
        self.guess = guess
        self.final = final
        self.override = override
        self.final_pred = final_pred
        self.meta = meta


class PredictorAgent:
    """Stage control of dbp_pred as the queue sees it."""

    def __init__(self, rng, kind_rng, layout, p_override=0.15, p_taken=0.5, p_bubble=0.0):
        self.rng = rng
        self.kind_rng = kind_rng
        self.layout = layout
        self.p_override = p_override
        self.p_taken = p_taken
        self.p_bubble = p_bubble
        self.paused = False
        self.force_override = 0
        self.reset()

    def reset(self):
        self.pc_valid = False
        self.pc = 0
        self.first = False
        self.s1 = None
        self.s2 = None
        self.s3 = None
        self.pending = None
        self.waiting_last = False

    def guess_for(self, pc):
        rng = self.rng
        start_offset = offset_of(pc)
        if rng.random() < self.p_taken:
            end_offset = rng.randint(start_offset, LAST_OFFSET)
            return BLOCK_PRED.pack(
                next_pc=random_pc(rng),
                end_offset=end_offset,
                taken=1,
                kind=self.kind_rng.choice(TAKEN_KINDS),
                rvc=self.kind_rng.getrandbits(1),
                hist=random_hist(rng),
            )
        return BLOCK_PRED.pack(
            next_pc=next_chunk_pc(pc), end_offset=LAST_OFFSET, taken=0, kind=CFI_NONE, rvc=0, hist=0
        )

    def final_for(self, pc, guess, override):
        if not override:
            return guess
        rng = self.rng
        kind_rng = self.kind_rng
        fields = BLOCK_PRED.unpack(guess)
        start_offset = offset_of(pc)
        was_taken = fields["taken"]

        # Kind or length alone can differ only where the guess is taken
        choice = rng.randrange(4)
        if was_taken and kind_rng.random() < 0.3:
            choice = kind_rng.choice((4, 5))
        if choice == 0:
            fields["next_pc"] = fields["next_pc"] ^ (1 + rng.getrandbits(PC_WIDTH - 1))
        elif choice == 1:
            fields["taken"] ^= 1
            fields["end_offset"] = rng.randint(start_offset, LAST_OFFSET)
            fields["next_pc"] = random_pc(rng)
        elif choice == 2:
            fields["end_offset"] = rng.randint(start_offset, LAST_OFFSET)
            fields["next_pc"] = random_pc(rng)
        elif choice == 3:
            hist = random_hist(rng)
            while hist == fields["hist"]:
                hist = random_hist(rng)
            fields["hist"] = hist
        elif choice == 4:
            fields["kind"] = kind_rng.choice([kind for kind in TAKEN_KINDS if kind != fields["kind"]])
        else:
            fields["rvc"] ^= 1

        # Give a block that became taken its own kind and length, and clear them otherwise
        if fields["taken"] and not was_taken:
            fields["kind"] = kind_rng.choice(TAKEN_KINDS)
            fields["rvc"] = kind_rng.getrandbits(1)
        elif not fields["taken"]:
            fields["kind"] = CFI_NONE
            fields["rvc"] = 0
        final = BLOCK_PRED.pack(**fields)
        if final == guess:
            fields["hist"] ^= 0x4 if fields["hist"] & 0x8 == 0 else 0xC
            final = BLOCK_PRED.pack(**fields)
        return final

    def new_block(self, idx):
        rng = self.rng
        pc = self.pc
        guess = self.guess_for(pc)
        override = rng.random() < self.p_override
        if self.force_override:
            self.force_override -= 1
            override = True
        final = self.final_for(pc, guess, override)
        final_pred = FINAL_PRED.pack(
            start_pc=pc,
            pred=final,
            slot_valid=rng.getrandbits(2),
            slot_offset=rng.getrandbits(8),
            slot_kind=rng.getrandbits(6),
            slot_taken=rng.getrandbits(2),
        )
        meta = self.layout.meta(rng, pc)
        return Block(idx, pc, guess, final, override, final_pred, meta)

    def propose(self, restart_target, room, room_last, bpu_idx):
        """Stage outputs of this cycle: (s0 fire, s1, s2, s3) as dicts or None."""
        restart = restart_target is not None
        s3 = None if restart else self.s3
        s2 = None if restart else self.s2
        override = s2 is not None and s2.override
        s1 = None if restart or override else self.s1
        fire = False
        self.waiting_last = False
        if self.pc_valid and not restart and not override and not self.paused:
            if room or (self.first and room_last):
                fire = self.rng.random() >= self.p_bubble
            elif self.first:
                self.waiting_last = True
        block = self.new_block(bpu_idx) if fire else None
        self.pending = (restart_target, s1, s2, s3, override, block)
        s1_rec = s1 and dict(idx=s1.idx, start_pc=s1.start_pc, pred=s1.guess)
        s2_rec = s2 and dict(idx=s2.idx, mismatch=int(s2.override), pred=s2.final)
        s3_rec = s3 and dict(idx=s3.idx, final_pred=s3.final_pred, meta=s3.meta)
        return int(fire), s1_rec, s2_rec, s3_rec

    def advance(self):
        restart_target, s1, s2, s3, override, block = self.pending
        self.pending = None
        if restart_target is not None:
            self.pc = restart_target
            self.pc_valid = True
            self.first = True
            self.s1 = self.s2 = self.s3 = None
            return
        if override:
            self.s3 = s2
            self.s2 = None
            self.s1 = None
            self.pc = BLOCK_PRED.unpack(s2.final)["next_pc"]
            return
        self.s3 = s2
        self.s2 = s1
        self.s1 = block
        if block is not None:
            self.pc = BLOCK_PRED.unpack(block.guess)["next_pc"]
            self.first = False


class Fetched:
    """One request that the fetch unit holds and no flush has voided."""

    def __init__(self, cycle, request):
        self.cycle = cycle
        self.idx = request["idx"]
        self.request = request
        self.start_offset = offset_of(request["start_pc"])
        self.end_offset = request["end_offset"]
        self.last_redirect = None


class FetchAgent:
    def __init__(self, rng, p_ready=1.0, p_stall=0.0, stall_range=(8, 40)):
        self.rng = rng
        self.p_ready = p_ready
        self.p_stall = p_stall
        self.stall_range = stall_range
        self.forced = None
        self.reset()

    def reset(self):
        self.held = []
        self.stall = 0

    def ready(self):
        if self.forced is not None:
            return int(self.forced)
        if self.stall:
            self.stall -= 1
            return 0
        if self.p_stall and self.rng.random() < self.p_stall:
            self.stall = self.rng.randint(*self.stall_range)
            return 0
        return int(self.rng.random() < self.p_ready)

    def truncate(self, idx):
        """Void the request for entry idx and every younger one."""
        for position, item in enumerate(self.held):
            if item.idx == idx:
                del self.held[position:]
                return

    def truncate_after(self, kept):
        """Void every request younger than the one held in kept.

        Work from the position, because with every entry live the index after
        the newest entry is that of the oldest.
        """
        position = self.held.index(kept)
        del self.held[position + 1 :]

    def observe(self, cycle, flush_idx, taken_word):
        if flush_idx is not None:
            self.truncate(flush_idx)
        if taken_word is not None:
            request = FETCH_REQ.unpack(taken_word)
            if self.held and request["idx"] != (self.held[-1].idx + 1) & IDX_MASK:
                raise AssertionError(
                    f"cycle {cycle}: request for entry {request['idx']} does not follow "
                    f"entry {self.held[-1].idx}"
                )
            self.held.append(Fetched(cycle, request))
            if len(self.held) > DEPTH:
                raise AssertionError(f"cycle {cycle}: fetch holds more than {DEPTH} entries")


class BackendAgent:
    """Execute and reorder buffer: redirects and in-order commits."""

    REDIRECT_CLASSES = (
        "cfi",
        "none",
        "replay",
        "replay_start",
        "replay_empty",
    )

    def __init__(
        self,
        rng,
        fetch,
        p_commit=0.7,
        p_redirect=0.05,
        p_illegal_commit=0.0,
        p_illegal_redirect=0.0,
        p_commit_stall=0.0,
        commit_stall_range=(20, 150),
        class_weights=(6, 1, 1, 1, 1),
        p_youngest=0.2,
    ):
        self.rng = rng
        self.fetch = fetch
        self.p_commit = p_commit
        self.p_redirect = p_redirect
        self.p_illegal_commit = p_illegal_commit
        self.p_illegal_redirect = p_illegal_redirect
        self.p_commit_stall = p_commit_stall
        self.commit_stall_range = commit_stall_range
        self.class_weights = class_weights
        self.p_youngest = p_youngest
        self.enabled = True
        self.commits_enabled = True
        self.redirects_enabled = True
        self.reset()

    def reset(self):
        self.commit_stall = 0

    # Eligibility
    def commit_candidate(self, cycle):
        if not self.fetch.held:
            return None
        head = self.fetch.held[0]
        if cycle < head.cycle + MIN_AGE:
            return None
        if head.last_redirect is not None and cycle <= head.last_redirect:
            return None
        return head

    def redirect_candidates(self, cycle, committing):
        items = self.fetch.held[1:] if committing else self.fetch.held
        return [item for item in items if cycle >= item.cycle + MIN_AGE]

    # Payloads
    def random_commit(self, idx, end_offset=LAST_OFFSET):
        rng = self.rng
        cond_mask = rng.getrandbits(end_offset + 1)
        if rng.random() < 0.6:
            taken_cfi = CFI.pack(
                valid=1,
                offset=rng.randint(0, end_offset),
                kind=rng.choice(CFI_KINDS),
                rvc=rng.getrandbits(1),
                target=random_pc(rng),
            )
        else:
            taken_cfi = 0
        return dict(idx=idx, cond_mask=cond_mask, taken_cfi=taken_cfi)

    def redirect_for(self, item, redirect_class=None, offset=None):
        rng = self.rng
        start, end = item.start_offset, item.end_offset
        if redirect_class is None:
            choices = list(self.REDIRECT_CLASSES)
            weights = list(self.class_weights)
            if end == start:
                weights[choices.index("replay")] = 0
            redirect_class = rng.choices(choices, weights)[0]
        redirect = dict(
            idx=item.idx,
            offset=0,
            kind=CFI_NONE,
            taken=0,
            rvc=rng.getrandbits(1),
            replay=0,
            empty=0,
            target=random_pc(rng),
        )
        if redirect_class == "cfi":
            redirect["kind"] = rng.choice(CFI_KINDS)
            redirect["taken"] = rng.getrandbits(1) if redirect["kind"] == CFI_COND else 1
            redirect["offset"] = rng.randint(start, end)
        elif redirect_class == "none":
            redirect["offset"] = rng.randint(start, end)
        elif redirect_class == "replay":
            redirect["replay"] = 1
            redirect["offset"] = rng.randint(start + 1, end)
        elif redirect_class == "replay_start":
            redirect["replay"] = 1
            redirect["empty"] = rng.getrandbits(1)
            redirect["offset"] = start
        elif redirect_class == "replay_empty":
            redirect["replay"] = 1
            redirect["empty"] = 1
            redirect["offset"] = rng.randint(start, end)
        else:
            raise ValueError(redirect_class)
        if offset is not None:
            redirect["offset"] = offset
        return redirect

    def illegal_commit(self, model):
        rng = self.rng
        if model.started and model.live() > 0:
            idx = (model.commit_idx() + rng.randint(1, DEPTH - 1)) & IDX_MASK
        else:
            idx = model.commit_idx() if rng.random() < 0.5 else rng.getrandbits(6)
        return self.random_commit(idx)

    def illegal_redirect(self, model, commit_legal):
        """A redirect naming an entry outside the live range, or None when every entry is live."""
        rng = self.rng
        base = (model.commit + int(commit_legal)) & 0x7F
        live_after = (model.bpu - base) & 0x7F
        if live_after >= DEPTH:
            return None
        dead = [idx for idx in range(DEPTH) if idx_distance(idx, base) >= live_after]
        redirect = self.redirect_for(
            Fetched(0, dict(idx=0, start_pc=0, end_offset=LAST_OFFSET)), "cfi"
        )
        redirect["idx"] = rng.choice(dead)
        return redirect

    def propose(self, cycle, model):
        """(commit, redirect, kinds) for this cycle; each payload a dict or None."""
        rng = self.rng
        commit = redirect = None
        commit_kind = redirect_kind = None
        if not self.enabled:
            return None, None, (None, None)

        if self.commit_stall:
            self.commit_stall -= 1
        elif self.p_commit_stall and rng.random() < self.p_commit_stall:
            self.commit_stall = rng.randint(*self.commit_stall_range)

        head = self.commit_candidate(cycle)
        if head is not None and head.idx != model.commit_idx():
            raise ModelError(f"fetch holds entry {head.idx} but the oldest is {model.commit_idx()}")
        if (
            self.commits_enabled
            and not self.commit_stall
            and head is not None
            and rng.random() < self.p_commit
        ):
            commit = self.random_commit(head.idx, head.end_offset)
            commit_kind = "legal"
        elif self.p_illegal_commit and rng.random() < self.p_illegal_commit:
            commit = self.illegal_commit(model)
            commit_kind = "illegal"

        if self.redirects_enabled and rng.random() < self.p_redirect:
            candidates = self.redirect_candidates(cycle, commit_kind == "legal")
            if candidates:
                if rng.random() < self.p_youngest:
                    item = candidates[-1]
                else:
                    item = rng.choice(candidates)
                redirect = self.redirect_for(item)
                redirect_kind = "legal"
        if (
            redirect is None
            and commit_kind != "illegal"
            and self.p_illegal_redirect
            and rng.random() < self.p_illegal_redirect
        ):
            redirect = self.illegal_redirect(model, commit_kind == "legal")
            if redirect is not None:
                redirect_kind = "illegal"
        return commit, redirect, (commit_kind, redirect_kind)

    def find(self, idx):
        for item in self.fetch.held:
            if item.idx == idx:
                return item
        return None

    def applied(self, cycle, commit_class, redirect_class, redirect):
        """Bookkeeping once the queue has taken the cycle's commit and redirect."""
        if commit_class == "legal":
            self.fetch.held.pop(0)
        if redirect_class in ("legal", "void"):
            item = self.find(redirect["idx"])
            if item is None:
                raise ModelError(f"redirect of entry {redirect['idx']} that fetch does not hold")
            if redirect_class == "void":
                self.fetch.truncate(item.idx)
                return
            replay = redirect["kind"] == CFI_NONE and redirect["replay"]
            item.end_offset = redirect["offset"] - 1 if replay else redirect["offset"]
            item.last_redirect = cycle
            self.fetch.truncate_after(item)
