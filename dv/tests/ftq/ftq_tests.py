"""Directed and random tests of the fetch target queue."""

import cocotb

from ftq_bench import FtqBench
from ftq_types import (
    BLOCK_PRED,
    CFI_KINDS,
    DEPTH,
    ERR_COMMIT,
    ERR_PORTS,
    ERR_REDIRECT,
    FETCH_REQ,
    IDX_MASK,
    KIND_NAMES,
    PTR_MASK,
    TAKEN_KINDS,
)


# Shared steps
async def started_bench(dut, name, seed, traffic=200, **knobs):
    bench = FtqBench(dut, name, seed, **knobs)
    await bench.start()
    await bench.start_queue()
    if traffic:
        await bench.run(traffic)
    return bench


def quiet(bench):
    """Stop the backend's own redirects and errors so that a directed one stands alone."""
    bench.backend.redirects_enabled = False
    bench.backend.p_illegal_commit = 0.0
    bench.backend.p_illegal_redirect = 0.0


async def wait_eligible(bench, predicate=lambda item: True, limit=400, skip_head=True):
    def found():
        items = bench.eligible(predicate)
        if skip_head and items and items[0] is bench.fetch.held[0]:
            items = items[1:]
        return items

    await bench.run_until(lambda: bool(found()), limit, "an entry old enough to redirect")
    return found()


def is_youngest(bench, idx):
    """True when idx is the youngest live entry, also with every entry live."""
    model = bench.model
    return (model.ptr_of(idx, model.commit) + 1) & PTR_MASK == model.bpu


def redirect_flush(bench, redirect):
    """Flush index that a legal redirect sends in the next cycle, or None.

    Call it before the cycle of the redirect.
    """
    x = redirect["idx"]
    if bench.model.is_void_redirect(redirect):
        return x
    if is_youngest(bench, x):
        return None
    return (x + 1) & IDX_MASK


def expect_flush(bench, wanted, label):
    out = bench.last[2]
    if wanted is None:
        bench.expect(
            not out.flush_valid, f"{label}: flush of {out.flush_idx} where none is expected"
        )
        return
    bench.expect(out.flush_valid == 1, f"{label}: no flush, expected one naming {wanted}")
    bench.expect(
        out.flush_idx == wanted, f"{label}: flush names {out.flush_idx}, expected {wanted}"
    )


def expect_errors(bench, wanted, label):
    """Check the model and the error reports of the last cycle against wanted, by port."""
    exp, out = bench.last[1], bench.last[2]
    bench.expect(exp.errors == wanted, f"{label}: model expects errors {exp.errors}, test {wanted}")
    for port in ERR_PORTS:
        valid, idx = out.err[port]
        if port in wanted:
            bench.expect(
                valid == 1 and idx == wanted[port],
                f"{label}: {port} error valid {valid} idx {idx}, expected idx {wanted[port]}",
            )
        else:
            bench.expect(valid == 0, f"{label}: {port} error idx {idx} not expected")


async def redirect_and_check(bench, redirect, label, youngest=None):
    """Send one legal redirect and check the restart, the flush and the corrected request.

    youngest, when given, states whether the redirect names the youngest live entry.
    """
    bench.fetch.forced = 1
    x = redirect["idx"]
    if youngest is not None:
        bench.expect(
            is_youngest(bench, x) == youngest,
            f"{label}: entry {x} youngest {is_youngest(bench, x)}, expected {youngest}",
        )
    flush = redirect_flush(bench, redirect)
    bench.inject_redirect = redirect
    await bench.step()
    inp, exp, out = bench.last
    bench.expect(
        exp.redirect_class in ("legal", "void") and out.restart["valid"],
        f"{label}: redirect of entry {x} not taken",
    )
    bench.expect(out.restart["target"] == redirect["target"], f"{label}: restart target")
    void = exp.void
    corrected = x if void else (x + 1) & IDX_MASK

    await bench.step()
    inp, exp, out = bench.last
    expect_flush(bench, flush, label)
    bench.expect(out.req_valid == 0, f"{label}: request valid in the cycle after the redirect")

    await bench.step()
    inp, exp, out = bench.last
    request = FETCH_REQ.unpack(out.req)
    bench.expect(out.req_valid == 1, f"{label}: corrected request not valid two cycles after")
    bench.expect(
        request["idx"] == corrected and request["start_pc"] == redirect["target"],
        f"{label}: corrected request {request}, expected entry {corrected} at {redirect['target']:#x}",
    )
    bench.fetch.forced = None
    return void


async def wait_u1(bench, idx, since, limit=600):
    """Return the first u1 record of entry idx seen from cycle since on."""
    for _ in range(limit):
        for cycle, u1 in bench.u1_seen:
            if cycle >= since and u1["idx"] == idx:
                return u1
        await bench.step()
    bench.fail(f"no u1 record for entry {idx} within {limit} cycles")


def expected_end_offset(redirect):
    if redirect["kind"] == 0 and redirect["replay"]:
        return redirect["offset"] - 1
    return redirect["offset"]


# Start and ready
@cocotb.test()
async def test_start_redirect(dut):
    """The first redirect after the sweep is the start, its index ignored."""
    bench = FtqBench(dut, "start_redirect", 11)
    target = 0x12_3456_789A
    start = bench.backend.redirect_for(bench.fetch_dummy(), "cfi")
    start.update(idx=37, target=target)
    bench.hold_redirect = start
    bench.hold_commit = bench.backend.random_commit(0)
    await bench.start()
    await bench.wait_sweep()
    bench.fetch.forced = 1

    # Both ports held valid through the sweep, both taken in the first ready cycle
    await bench.step()
    bench.hold_redirect = None
    bench.hold_commit = None
    inp, exp, out = bench.last
    bench.expect(out.redirect_ready and out.commit_ready, "ready low after the sweep")
    bench.expect(exp.redirect_class == "start" and out.restart["valid"], "start not taken")
    bench.expect(out.restart["target"] == target, "start target")
    bench.expect(exp.commit_class == "illegal", "commit before the start not refused")
    expect_errors(bench, {ERR_COMMIT: 0}, "start")

    await bench.step()
    inp, exp, out = bench.last
    bench.expect(not out.flush_valid, "flush after the start")
    bench.expect(inp.s0_fire and out.bpu_idx == 0, "first block does not take entry 0")

    await bench.step()
    inp, exp, out = bench.last
    request = FETCH_REQ.unpack(out.req)
    bench.expect(out.req_valid and request["idx"] == 0, "no request for entry 0 two cycles after")
    bench.expect(request["start_pc"] == target, "first request does not start at the target")

    bench.fetch.forced = None
    await bench.run(600)
    await bench.drain()
    bench.summary()


@cocotb.test()
async def test_first_cycle_accesses(dut):
    """Commit alone, then redirect alone, in the first cycles after the sweep."""
    bench = FtqBench(dut, "first_cycle_accesses", 12)
    bench.hold_commit = bench.backend.random_commit(0)
    await bench.start()
    await bench.wait_sweep()
    await bench.step()
    bench.hold_commit = None
    bench.expect(bench.last[1].commit_class == "illegal", "commit before the start not refused")
    expect_errors(bench, {ERR_COMMIT: 0}, "early commit")
    await bench.run(5)
    bench.expect(not bench.model.started, "queue started without a redirect")
    await bench.start_queue(0x40)
    await bench.run(300)
    await bench.drain()
    bench.summary()


# Redirect kinds
REDIRECT_CASES = [("cfi", kind) for kind in CFI_KINDS] + [
    ("none", None),
    ("replay", None),
    ("replay_start", 0),
    ("replay_start", 1),
    ("replay_empty", None),
]


@cocotb.test()
async def test_redirect_kinds(dut):
    """Every redirect kind, the void rule at the start offset and with the empty flag."""
    bench = await started_bench(dut, "redirect_kinds", 21, p_override=0.1)
    quiet(bench)
    for redirect_class, option in REDIRECT_CASES:
        label = f"{redirect_class} {KIND_NAMES[option] if redirect_class == 'cfi' else option}"

        def wanted(item):
            if redirect_class == "replay":
                return item.end_offset > item.start_offset
            if redirect_class == "replay_empty":
                return item.end_offset > item.start_offset + 1
            return True

        items = await wait_eligible(bench, wanted)
        item = bench.rng.choice(items)
        redirect = bench.backend.redirect_for(item, redirect_class)
        if redirect_class == "cfi":
            redirect["kind"] = option
            if option != 1:
                redirect["taken"] = 1
        elif redirect_class == "replay_start":
            redirect["empty"] = option
        elif redirect_class == "replay_empty":
            redirect["offset"] = bench.rng.randint(item.start_offset + 1, item.end_offset)
        since = bench.cycle
        void = await redirect_and_check(bench, redirect, label)
        should_void = redirect_class in ("replay_start", "replay_empty")
        bench.expect(void == should_void, f"{label}: void {void}, expected {should_void}")
        if not void:
            u1 = await wait_u1(bench, redirect["idx"], since)
            wanted_end = expected_end_offset(redirect)
            bench.expect(
                u1["end_offset"] == wanted_end,
                f"{label}: committed end offset {u1['end_offset']}, expected {wanted_end}",
            )
        bench.log.info("redirect_kinds: %s passed", label)
        await bench.run(20)
    await bench.drain()
    bench.summary()


# Override
def rewrite_hist(bench, block):
    guess = block.guess
    block.final = guess ^ 0x4 if guess & 0x8 == 0 else guess ^ 0xC


def taken_guess(bench, block):
    """Make the guess taken where it is not, keeping its end and next PC."""
    fields = BLOCK_PRED.unpack(block.guess)
    if not fields["taken"]:
        fields.update(
            taken=1, kind=bench.kind_rng.choice(TAKEN_KINDS), rvc=bench.kind_rng.getrandbits(1)
        )
    block.guess = BLOCK_PRED.pack(**fields)
    return fields


def rewrite_kind(bench, block):
    fields = taken_guess(bench, block)
    fields["kind"] = bench.kind_rng.choice([kind for kind in TAKEN_KINDS if kind != fields["kind"]])
    block.final = BLOCK_PRED.pack(**fields)


def rewrite_rvc(bench, block):
    fields = taken_guess(bench, block)
    fields["rvc"] ^= 1
    block.final = BLOCK_PRED.pack(**fields)


def expect_request_pred(bench, idx, pred_word, label):
    """Check that the request of the last cycle is entry idx with the given block."""
    out = bench.last[2]
    pred = BLOCK_PRED.unpack(pred_word)
    request = FETCH_REQ.unpack(out.req)
    bench.expect(out.req_valid == 1, f"{label}: no request for entry {idx}")
    seen = {name: request[name] for name in ("idx", "end_offset", "taken", "kind", "rvc", "next_pc")}
    wanted = dict(
        idx=idx,
        end_offset=pred["end_offset"],
        taken=pred["taken"],
        kind=pred["kind"],
        rvc=pred["rvc"],
        next_pc=pred["next_pc"],
    )
    bench.expect(seen == wanted, f"{label}: request {seen}, expected {wanted}")


@cocotb.test()
async def test_override_flush(dut):
    """Overrides of a sent entry, of the entry at the fetch pointer and of an unsent one, and
    overrides that change only the history bits, the kind or the length flag."""
    bench = await started_bench(dut, "override_flush", 31, p_override=0.0, p_redirect=0.0)
    quiet(bench)
    pred = bench.pred

    async def override_next(ready_s1, ready_s2, stall_before=0, rewrite=None):
        bench.fetch.forced = 0 if stall_before else 1
        await bench.run(stall_before)

        # Let fetch take every written entry, so that it meets the guess at s1
        if rewrite is not None and not stall_before:
            pred.paused = True
            await bench.run_until(
                lambda: bench.model.fetch == bench.model.bpu, 80, "fetch at the prediction pointer"
            )
            pred.paused = False
        pred.force_override = 1
        await bench.run_until(lambda: pred.s1 is not None and pred.s1.override, 8, "forced block")
        block = pred.s1

        # Rewrite the block before its guess reaches s1
        if rewrite is not None:
            rewrite(bench, block)
        bench.fetch.forced = ready_s1
        await bench.step()
        if rewrite is not None and ready_s1 and not stall_before:
            expect_request_pred(bench, block.idx, block.guess, "guess at s1")
        bench.fetch.forced = ready_s2
        await bench.step()
        inp, exp, out = bench.last
        bench.expect(exp.override and inp.s2["idx"] == block.idx, "override not in s2")
        bench.fetch.forced = 1
        await bench.step()
        inp, exp, out = bench.last
        bench.expect(
            out.flush_valid and out.flush_idx == block.idx,
            f"flush {out.flush_valid}/{out.flush_idx} after the override of {block.idx}",
        )
        return block

    # Sent at s1, fetch pointer past the entry
    block = await override_next(1, 1)
    request = FETCH_REQ.unpack(bench.last[2].req)
    bench.expect(
        bench.last[2].req_valid and request["idx"] == block.idx,
        "overridden entry not sent again in the cycle of the flush",
    )
    bench.log.info("override_flush: rollback of a sent entry passed")
    await bench.run(10)

    # At the fetch pointer, taken in the override cycle
    await override_next(0, 1)
    bench.log.info("override_flush: entry at the fetch pointer passed")
    await bench.run(10)

    # Not yet sent
    block = await override_next(0, 0, stall_before=6)
    bench.log.info("override_flush: unsent entry passed")
    await bench.run(10)

    # History bits alone differ
    await override_next(1, 1, rewrite=rewrite_hist)
    bench.log.info("override_flush: history-only override passed")
    await bench.run(10)

    # Kind or length alone differs, sent again in the cycle of the flush
    for label, rewrite in (("kind", rewrite_kind), ("length", rewrite_rvc)):
        block = await override_next(1, 1, rewrite=rewrite)
        expect_request_pred(bench, block.idx, block.final, f"{label}-only override")
        bench.log.info("override_flush: %s-only override of a sent entry passed", label)
        await bench.run(10)
        block = await override_next(0, 0, stall_before=6, rewrite=rewrite)
        bench.fetch.forced = 1
        await bench.run_until(
            lambda: bench.last[2].req_valid
            and FETCH_REQ.unpack(bench.last[2].req)["idx"] == block.idx,
            80,
            f"request of the {label}-only override",
        )
        expect_request_pred(bench, block.idx, block.final, f"{label}-only override, unsent")
        bench.log.info("override_flush: %s-only override of an unsent entry passed", label)
        await bench.run(10)

    # Overrides in random traffic
    pred.p_override = 0.3
    bench.fetch.p_ready = 0.6
    bench.backend.redirects_enabled = True
    await bench.run(3000)
    await bench.drain()
    bench.summary()
    for key in (
        "override_rollback",
        "override_at_fetch",
        "override_unsent",
        "override_kind_rvc_only",
        "override_hist_only",
    ):
        bench.expect(bench.stats[key] > 0, f"no {key} case seen")


# Queue full
async def fill(bench, live):
    bench.backend.commits_enabled = False
    await bench.run_until(lambda: bench.model.live() >= live, 400, f"{live} live entries")
    bench.fetch.forced = 1
    await bench.run_until(
        lambda: len(bench.eligible()) == bench.model.live(), 100, "every entry sent and aged"
    )


def youngest(bench):
    return bench.fetch.held[-1]


@cocotb.test()
async def test_redirect_queue_full(dut):
    """Redirects with 63 and 64 live entries, the flush rule at the youngest entry, and the
    corrected block that waits for a commit."""
    bench = await started_bench(dut, "redirect_queue_full", 41, p_override=0.0, p_redirect=0.0)
    quiet(bench)

    # Room low: 63 live, a redirect of the youngest takes the last entry
    await fill(bench, DEPTH - 1)
    bench.expect(bench.model.live() == DEPTH - 1, f"{bench.model.live()} live, expected 63")
    bench.expect(not bench.last[2].room and bench.last[2].room_last, "room with 63 live")
    item = youngest(bench)
    await redirect_and_check(
        bench, bench.backend.redirect_for(item, "cfi"), "youngest of 63", youngest=True
    )
    await bench.run(2)
    bench.expect(bench.model.live() == DEPTH, "corrected block did not take the last entry")
    out = bench.last[2]
    bench.expect(not out.room and not out.room_last, "room reported with a full queue")

    # Full: a redirect of an older entry restarts at once
    await fill(bench, DEPTH)
    item = bench.fetch.held[20]
    await redirect_and_check(
        bench, bench.backend.redirect_for(item, "cfi"), "older entry, full", youngest=False
    )
    bench.log.info("redirect_queue_full: redirect of an older entry with the queue full passed")

    # Full: void of the block that took the last entry reuses it at once
    await fill(bench, DEPTH - 1)
    await redirect_and_check(
        bench, bench.backend.redirect_for(youngest(bench), "cfi"), "to full", youngest=True
    )
    await fill(bench, DEPTH)
    item = youngest(bench)
    void = await redirect_and_check(
        bench, bench.backend.redirect_for(item, "replay_start"), "void, full", youngest=True
    )
    bench.expect(void, "replay at the start offset did not void")
    bench.log.info("redirect_queue_full: void with the queue full passed")

    # Full: the block that took the last entry redirects, its corrected block waits
    await fill(bench, DEPTH)
    item = youngest(bench)
    redirect = bench.backend.redirect_for(item, "cfi")
    bench.expect(is_youngest(bench, item.idx), "redirect of the last entry: not the youngest")
    bench.fetch.forced = 1
    bench.inject_redirect = redirect
    await bench.step()
    bench.expect(bench.last[2].restart["valid"], "redirect with the queue full not taken")

    # The oldest entry has the index after the youngest, so no flush may name it
    await bench.step()
    expect_flush(bench, None, "youngest of 64")
    bench.expect(bench.fetch.held[0].idx == (item.idx + 1) & IDX_MASK, "oldest entry not held")
    await bench.run(11)
    bench.expect(bench.pred.waiting_last, "corrected block not waiting for room")
    bench.expect(bench.stats["wait_for_commit_cycles"] >= 10, "corrected block did not wait")
    bench.expect(not bench.last[2].req_valid, "request while the corrected block waits")
    head = bench.fetch.held[0]
    bench.inject_commit = bench.backend.random_commit(head.idx, head.end_offset)
    await bench.step()
    bench.expect(bench.last[1].commit_class == "legal", "commit of the oldest entry refused")
    await bench.step()
    bench.expect(not bench.last[2].req_valid, "corrected request one cycle after the commit")
    await bench.step()
    out = bench.last[2]
    request = FETCH_REQ.unpack(out.req)
    bench.expect(
        out.req_valid and request["start_pc"] == redirect["target"],
        "corrected request not sent two cycles after the commit",
    )
    bench.log.info("redirect_queue_full: corrected block waiting for a commit passed")

    bench.backend.commits_enabled = True
    bench.fetch.forced = None
    await bench.run(200)
    await bench.drain()
    bench.summary()


# Errors
@cocotb.test()
async def test_commit_errors(dut):
    """Commits of a younger entry, of a dead index and on an empty queue are dropped."""
    bench = await started_bench(dut, "commit_errors", 51, p_redirect=0.0)
    quiet(bench)
    bench.backend.commits_enabled = False
    await bench.run_until(lambda: bench.model.live() >= 10, 100, "ten live entries")
    model = bench.model

    # Younger live entry
    idx = (model.commit_idx() + 3) & IDX_MASK
    bench.inject_commit = bench.backend.random_commit(idx)
    await bench.step()
    expect_errors(bench, {ERR_COMMIT: idx}, "younger commit")

    # Dead index
    idx = (model.bpu_idx() + 5) & IDX_MASK
    bench.inject_commit = bench.backend.random_commit(idx)
    await bench.step()
    expect_errors(bench, {ERR_COMMIT: idx}, "dead commit")
    await bench.run(3)
    bench.expect(not bench.last[2].u1["valid"], "dropped commit reached u1")

    # Empty queue, index of the commit pointer
    bench.backend.commits_enabled = True
    await bench.drain()
    idx = model.commit_idx()
    bench.pred.paused = True
    bench.inject_commit = bench.backend.random_commit(idx)
    await bench.step()
    expect_errors(bench, {ERR_COMMIT: idx}, "commit on an empty queue")
    await bench.run(4)
    bench.pred.paused = False

    # Random younger commits in traffic
    bench.backend.p_illegal_commit = 0.05
    await bench.run(3000)
    await bench.drain()
    bench.summary()
    bench.expect(bench.stats["error_commit"] > 20, "few commit errors in traffic")


@cocotb.test()
async def test_redirect_errors(dut):
    """Redirects of dead entries and of the entry committed in the same cycle are dropped."""
    bench = await started_bench(dut, "redirect_errors", 61, p_redirect=0.0)
    quiet(bench)
    model = bench.model
    bench.backend.commits_enabled = False
    await bench.run_until(lambda: bench.model.live() >= 12, 100, "twelve live entries")

    # Beyond the prediction pointer
    redirect = bench.backend.redirect_for(bench.fetch_dummy(), "cfi")
    redirect["idx"] = (model.bpu_idx() + 7) & IDX_MASK
    bench.inject_redirect = redirect
    await bench.step()
    inp, exp, out = bench.last
    bench.expect(exp.redirect_class == "illegal" and not out.restart["valid"], "dead redirect")
    expect_errors(bench, {ERR_REDIRECT: redirect["idx"]}, "dead redirect")
    await bench.step()
    bench.expect(not bench.last[2].flush_valid, "flush after a dropped redirect")

    # Entry committed in the same cycle
    bench.fetch.forced = 1
    await bench.run_until(lambda: bool(bench.backend.commit_candidate(bench.cycle)), 50, "aged head")
    head = bench.fetch.held[0]
    bench.inject_commit = bench.backend.random_commit(head.idx, head.end_offset)
    redirect = bench.backend.redirect_for(head, "cfi")
    bench.inject_redirect = redirect
    await bench.step()
    inp, exp, out = bench.last
    bench.expect(exp.commit_class == "legal", "commit refused")
    bench.expect(exp.redirect_class == "illegal", "redirect of the committed entry taken")
    bench.expect(not out.restart["valid"], "restart for a dropped redirect")
    expect_errors(bench, {ERR_REDIRECT: head.idx}, "redirect of the entry committed beside it")
    bench.fetch.forced = None

    # Entry committed earlier
    redirect = dict(redirect)
    bench.inject_redirect = redirect
    await bench.step()
    expect_errors(bench, {ERR_REDIRECT: head.idx}, "stale redirect")

    # Empty queue
    bench.backend.commits_enabled = True
    await bench.drain()
    bench.pred.paused = True
    redirect = dict(redirect, idx=model.commit_idx())
    bench.inject_redirect = redirect
    await bench.step()
    bench.expect(bench.last[1].redirect_class == "illegal", "redirect on an empty queue taken")
    expect_errors(bench, {ERR_REDIRECT: redirect["idx"]}, "redirect on an empty queue")
    await bench.run(3)
    bench.pred.paused = False

    bench.backend.p_illegal_redirect = 0.05
    bench.backend.redirects_enabled = True
    await bench.run(3000)
    await bench.drain()
    bench.summary()
    bench.expect(bench.stats["error_redirect"] > 20, "few redirect errors in traffic")


@cocotb.test()
async def test_errors_same_cycle(dut):
    """A dropped commit and a dropped redirect in one cycle raise both reports in that cycle."""
    bench = await started_bench(dut, "errors_same_cycle", 71, p_redirect=0.0)
    quiet(bench)
    model = bench.model
    bench.backend.commits_enabled = False
    await bench.run_until(lambda: model.live() >= 8, 100, "eight live entries")
    commit = bench.backend.random_commit((model.commit_idx() + 2) & IDX_MASK)
    redirect = bench.backend.redirect_for(bench.fetch_dummy(), "cfi")
    redirect["idx"] = (model.bpu_idx() + 3) & IDX_MASK
    bench.inject_commit = commit
    bench.inject_redirect = redirect
    await bench.step()
    expect_errors(bench, {ERR_COMMIT: commit["idx"], ERR_REDIRECT: redirect["idx"]}, "both dropped")
    await bench.step()
    expect_errors(bench, {}, "cycle after both dropped")
    await bench.run(3)
    bench.backend.commits_enabled = True
    await bench.drain()
    bench.summary()


# Same-cycle and back-to-back traffic
@cocotb.test()
async def test_redirect_commit_same_cycle(dut):
    """A commit and a redirect in one cycle, on other entries and on the same entry."""
    bench = await started_bench(dut, "redirect_commit_same_cycle", 81, p_redirect=0.0)
    quiet(bench)
    backend = bench.backend
    for round_number in range(12):
        backend.commits_enabled = False
        await bench.run_until(lambda: len(bench.eligible()) >= 4, 200, "four aged entries")
        head = bench.fetch.held[0]
        same = round_number % 3 == 2
        if same:
            target_item = head
        else:
            target_item = bench.rng.choice(bench.eligible()[1:])
        redirect_class = "replay_start" if round_number % 3 == 1 else "cfi"
        bench.inject_commit = backend.random_commit(head.idx, head.end_offset)
        bench.inject_redirect = backend.redirect_for(target_item, redirect_class)
        await bench.step()
        inp, exp, out = bench.last
        bench.expect(exp.commit_class == "legal", "commit refused")
        if same:
            bench.expect(exp.redirect_class == "illegal", "same-entry redirect taken")
            bench.expect(not out.restart["valid"], "restart for a same-entry redirect")
        else:
            bench.expect(out.restart["valid"], "redirect beside a commit not taken")
        await bench.step()
        u1 = bench.last[2].u1
        bench.expect(u1["valid"] and u1["idx"] == head.idx, "commit beside a redirect lost")
        backend.commits_enabled = True
        await bench.run(30)
    await bench.drain()
    bench.summary()


@cocotb.test()
async def test_back_to_back_redirects(dut):
    """Redirects in consecutive cycles, and a commit in the cycle after a redirect.

    A second redirect of the same entry finds it youngest and sends no flush.
    """
    bench = await started_bench(dut, "back_to_back_redirects", 91, p_redirect=0.0)
    quiet(bench)
    backend = bench.backend
    rng = bench.rng
    for round_number in range(12):
        backend.commits_enabled = False
        await bench.run_until(lambda: len(bench.eligible()) >= 6, 200, "six aged entries")
        items = bench.eligible()
        bench.fetch.forced = 1
        mode = round_number % 4
        if mode == 3:
            first_item = items[0]
        else:
            first_item = items[rng.randint(2, len(items) - 1)]
        if mode == 1:
            first_class = "replay_start"
        else:
            first_class = "cfi"
        first = backend.redirect_for(first_item, first_class)
        first_flush = redirect_flush(bench, first)
        bench.inject_redirect = first
        await bench.step()
        bench.expect(bench.last[2].restart["valid"], "first redirect not taken")
        if mode == 2:
            # Same entry again, at or before the first offset
            item = backend.find(first_item.idx)
            second = backend.redirect_for(item, "cfi")
            second["offset"] = rng.randint(item.start_offset, first["offset"])
            second_idx = first_item.idx
        elif mode == 3:
            # Commit the redirected entry in the next cycle
            second = None
            first_head = bench.fetch.held[0]
            bench.inject_commit = backend.random_commit(first_head.idx, first_head.end_offset)
        else:
            older = items[rng.randint(1, items.index(first_item) - 1)]
            second = backend.redirect_for(older, "cfi")
            second_idx = older.idx
        if second is not None:
            second_flush = redirect_flush(bench, second)
            if mode == 2:
                bench.expect(second_flush is None, "second redirect of the entry expects a flush")
            bench.inject_redirect = second
        since = bench.cycle
        await bench.step()
        inp, exp, out = bench.last
        expect_flush(bench, first_flush, f"round {round_number}, first redirect")
        if second is not None:
            bench.expect(out.restart["valid"], "second redirect not taken")
            await bench.step()
            expect_flush(bench, second_flush, f"round {round_number}, second redirect")
            await bench.step()
            out = bench.last[2]
            request = FETCH_REQ.unpack(out.req)
            bench.expect(
                out.req_valid and request["start_pc"] == second["target"],
                "corrected request of the second redirect",
            )
        else:
            bench.expect(exp.commit_class == "legal", "commit after a redirect refused")
        bench.fetch.forced = None
        backend.commits_enabled = True
        if mode == 2:
            u1 = await wait_u1(bench, second_idx, since)
            bench.expect(u1["end_offset"] == second["offset"], "second redirect's end offset")
        await bench.run(40)
    await bench.drain()
    bench.summary()


# Reset
@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Resets in mid-traffic and in the sweep, with accesses in the first cycle after each."""
    bench = await started_bench(
        dut, "reset_mid_traffic", 101, traffic=0, p_ready=0.7, p_redirect=0.05, p_override=0.2
    )
    rng = bench.rng
    for round_number in range(4):
        await bench.run(rng.randint(200, 900))
        bench.log.info(
            "reset_mid_traffic: round %d, reset with %d live entries", round_number, bench.model.live()
        )
        hold_redirect = round_number != 1
        hold_commit = round_number != 2
        if hold_redirect:
            start = bench.backend.redirect_for(bench.fetch_dummy(), "cfi")
            bench.hold_redirect = start
        if hold_commit:
            bench.hold_commit = bench.backend.random_commit(rng.getrandbits(6))
        if round_number == 3:
            await bench.reset(cycles=2, sweep=40)
            await bench.run(20)
            bench.log.info("reset_mid_traffic: reset again in the sweep")
        await bench.reset(cycles=rng.randint(1, 5))
        await bench.wait_sweep()
        await bench.step()
        inp, exp, out = bench.last
        bench.hold_redirect = None
        bench.hold_commit = None
        bench.expect(out.redirect_ready and out.commit_ready, "ready low after the sweep")
        if hold_redirect:
            bench.expect(exp.redirect_class == "start", "held redirect not taken as the start")
        else:
            await bench.start_queue()
        if hold_commit:
            bench.expect(exp.commit_class == "illegal", "held commit taken after reset")
    await bench.run(500)
    await bench.drain()
    bench.summary()


# Random traffic on fixed seeds
async def random_run(dut, name, seed, cycles, resets=0, **knobs):
    bench = await started_bench(dut, name, seed, traffic=0, **knobs)
    rng = bench.rng
    reset_points = sorted(rng.randint(1000, cycles - 500) for _ in range(resets))
    done = 0
    for point in reset_points + [cycles]:
        await bench.run(point - done)
        done = point
        if point != cycles:
            await bench.reset(cycles=rng.randint(1, 4))
            await bench.start_queue()
    await bench.drain(limit=4000)
    bench.summary()
    return bench


def require(bench, keys):
    missing = [key for key in keys if bench.stats[key] == 0]
    bench.expect(not missing, f"random run never covered {missing}")


@cocotb.test()
async def test_random_flow(dut):
    """Mixed traffic with backpressure, overrides and every redirect kind."""
    bench = await random_run(
        dut,
        "random_flow",
        1001,
        20000,
        p_ready=0.8,
        p_fetch_stall=0.01,
        p_redirect=0.04,
        p_override=0.15,
        p_bubble=0.05,
        p_commit=0.6,
    )
    require(
        bench,
        [f"kind_{name}" for name in ("cond", "jump", "ijump", "call", "ret", "poppush", "none")]
        + ["kind_none_replay", "kind_none_replay_start", "kind_none_replay_empty"]
        + ["override_rollback", "override_unsent", "redirect_commit_other", "request_from_s1"]
        + [f"request_kind_{name}" for name in KIND_NAMES.values()]
        + ["request_rvc", "override_kind_rvc_only"]
        + ["redirect_oldest_legal", "redirect_oldest_void"],
    )


@cocotb.test()
async def test_random_full(dut):
    """Slow commits and fetch stalls keep the queue full."""
    bench = await random_run(
        dut,
        "random_full",
        1002,
        20000,
        p_ready=0.9,
        p_fetch_stall=0.01,
        p_redirect=0.015,
        p_override=0.1,
        p_commit=0.25,
        p_commit_stall=0.01,
        p_youngest=0.6,
    )
    require(
        bench,
        [
            "full_cycles",
            "room_low_cycles",
            "redirect_full",
            "wait_for_commit_cycles",
            "redirect_youngest_legal",
        ],
    )


@cocotb.test()
async def test_random_storm(dut):
    """Dense redirects: back-to-back, voids and redirects beside commits."""
    bench = await random_run(
        dut,
        "random_storm",
        1003,
        15000,
        p_ready=0.7,
        p_redirect=0.35,
        p_override=0.2,
        p_commit=0.8,
    )
    require(
        bench,
        [
            "redirect_back_to_back",
            "kind_none_replay_start",
            "redirect_commit_other",
            "redirect_over_override",
        ],
    )


@cocotb.test()
async def test_random_errors(dut):
    """Legal traffic mixed with dropped commits and redirects."""
    bench = await random_run(
        dut,
        "random_errors",
        1004,
        15000,
        p_ready=0.8,
        p_redirect=0.05,
        p_override=0.15,
        p_commit=0.6,
        p_illegal_commit=0.02,
        p_illegal_redirect=0.02,
        p_commit_stall=0.005,
    )
    require(bench, ["error_commit", "error_redirect", "redirect_commit_same"])


@cocotb.test()
async def test_random_resets(dut):
    """Random traffic with resets at random points."""
    await random_run(
        dut,
        "random_resets",
        1005,
        12000,
        resets=3,
        p_ready=0.75,
        p_redirect=0.05,
        p_override=0.2,
        p_commit=0.6,
        p_commit_stall=0.005,
    )
