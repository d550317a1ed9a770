"""Return address stack tests."""

import random

import cocotb

from ras_bench import (
    Knobs,
    OP_NONE,
    OP_POP,
    OP_POP_PUSH,
    OP_PUSH,
    RasBench,
    coroutine_ops,
    op_stream,
    random_ops,
    recursion_ops,
)
from ras_model import RAS_DEPTH


def rng_for(salt):
    return random.Random(cocotb.RANDOM_SEED * 1000 + salt)


def require(bench, name, minimum=1):
    seen = bench.cover[name]
    assert seen >= minimum, f"{name} seen {seen} times, at least {minimum} needed"


async def run_stream(dut, salt, ops, knobs=None, limit=200_000):
    rng = rng_for(salt)
    stream = op_stream(rng, ops)
    bench = RasBench(dut, rng.getrandbits(32), stream, knobs, log=dut._log.info)
    await bench.start()
    dut._log.info(f"stream of {len(stream)} blocks")
    await bench.run(limit)
    return bench


@cocotb.test()
async def test_calls_and_returns(dut):
    """Direct and indirect calls and returns on a mostly predicted path."""
    rng = rng_for(1)
    bench = await run_stream(dut, 1, random_ops(rng, 800), Knobs(diverge_rate=0.03))
    require(bench, "s1_checked", 500)
    require(bench, "restore_op_1")
    require(bench, "restore_op_2")
    require(bench, "commit_icall", 50)


@cocotb.test()
async def test_deep_recursion(dut):
    """Recursion 40 deep, twice, with wrong paths: the oldest calls drop and
    the returns past the 16th find the stack empty."""
    ops = recursion_ops(40) + random_ops(rng_for(2), 50) + recursion_ops(24, body=0)
    bench = await run_stream(dut, 2, ops, Knobs(diverge_rate=0.05))
    require(bench, "push_full", 10)
    require(bench, "pop_empty", 10)
    assert bench.cover["max_depth"] == RAS_DEPTH, f"depth reached {bench.cover['max_depth']}"


@cocotb.test()
async def test_unwind_through_commits(dut):
    """Recursion 16 deep with slow returns, so every return address is read
    from the committed stack after its queue entry was reused."""
    ops = [OP_PUSH] * RAS_DEPTH + [OP_NONE] * 200 + [OP_POP, OP_NONE, OP_NONE] * RAS_DEPTH
    bench = await run_stream(dut, 3, ops, Knobs(diverge_rate=0.05))
    reads = [bench.s1_reads[position] for position, op in enumerate(ops) if op == OP_POP]
    expected = [(1, block.push_addr) for block in reversed(bench.stream[:RAS_DEPTH])]
    assert reads == expected, "returns did not read the committed calls in reverse order"


@cocotb.test()
async def test_long_call(dut):
    """A call whose return comes 300 blocks later, past several reuses of its
    queue entry, with wrong-path calls and returns in between."""
    gap = 300
    ops = [OP_PUSH] + [OP_NONE] * gap + [OP_POP]
    knobs = Knobs(diverge_rate=0.15, wrong_redirect_rate=0.1)
    bench = await run_stream(dut, 4, ops, knobs)
    call = bench.stream[0]
    read = bench.s1_reads[len(ops) - 1]
    assert read == (1, call.push_addr), f"return read {read}, expected the call's {call.push_addr:#x}"
    require(bench, "redirect_wrong_path")


@cocotb.test()
async def test_wrong_path_undo(dut):
    """Frequent mispredictions, wrong-path calls and returns, redirects of
    wrong-path entries ahead of the older one, replays and voided entries."""
    knobs = Knobs(
        diverge_rate=0.25,
        wrong_redirect_rate=0.15,
        replay_rate=0.03,
        same_op_redirect_rate=0.03,
        void_rate=0.25,
        resolve_delay=(2, 30),
    )
    bench = await run_stream(dut, 5, random_ops(rng_for(5), 1500), knobs)
    for name in (
        "restore_op_0",
        "restore_op_1",
        "restore_op_2",
        "restore_op_3",
        "redirect_void",
        "redirect_wrong_path",
        "redirect_replay",
        "redirect_same_op",
        "redirect_meets_s2",
        "back_to_back_redirects",
        "restore_meets_u2",
        "s2_meets_u2_push",
        "restore_icall",
        "commit_icall",
    ):
        require(bench, name)


@cocotb.test()
async def test_pop_then_push(dut):
    """Coroutine swaps: pop-then-push at s2 and on redirects."""
    knobs = Knobs(diverge_rate=0.12, wrong_redirect_rate=0.05)
    bench = await run_stream(dut, 6, coroutine_ops(rng_for(6), 1200), knobs)
    require(bench, "restore_op_3")
    pop_push_blocks = sum(block.op == OP_POP_PUSH for block in bench.stream)
    assert pop_push_blocks > 50, f"{pop_push_blocks} pop-then-push blocks"


@cocotb.test()
async def test_full_queue(dut):
    """Long commit stalls fill the queue, and redirects meet a full queue."""
    knobs = Knobs(diverge_rate=0.06, commit_rate=0.5, commit_pause=(0.02, 120), resolve_delay=(2, 80))
    bench = await run_stream(dut, 7, random_ops(rng_for(7), 2000), knobs)
    assert bench.cover["max_live"] >= 63, f"queue reached {bench.cover['max_live']} entries"
    require(bench, "queue_full", 50)


@cocotb.test()
async def test_random_long(dut):
    """Long random stream with call-heavy and return-heavy phases."""
    rng = rng_for(8)
    ops = []
    for _ in range(12):
        ops += random_ops(rng, 300, weights=rng.choice([(5, 2, 2, 1), (3, 5, 1, 1), (3, 1, 5, 1), (2, 2, 2, 4)]))
    knobs = Knobs(diverge_rate=0.1, wrong_redirect_rate=0.05, replay_rate=0.01, resolve_delay=(2, 20))
    bench = await run_stream(dut, 8, ops, knobs, limit=400_000)
    require(bench, "push_full")
    require(bench, "pop_empty")
    require(bench, "restore_meets_u2")


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic, then an operation in the first cycle out of
    reset: a push after the first reset and a pop of the empty stack after
    the second."""
    rng = rng_for(9)
    bench = RasBench(dut, rng.getrandbits(32), op_stream(rng, random_ops(rng, 2000)), Knobs(diverge_rate=0.1))
    await bench.start()
    for first_op in (OP_PUSH, OP_POP):
        for _ in range(rng.randint(150, 250)):
            await bench.step()
        assert bench.entries, "no traffic in flight at the reset"
        dut._log.info(f"reset at cycle {bench.cycle} with {len(bench.entries)} entries live")
        await bench.reset()

        # First cycle out of reset: a block in s2 straight away
        length = 2000 if first_op == OP_PUSH else 300
        bench.stream = op_stream(rng, [first_op] + random_ops(rng, length))
        entry = bench.new_entry()
        entry.diverged = False
        bench.wrong_path = False
        await bench.step(first=entry)
        expected = (1, bench.stream[0].push_addr) if first_op == OP_PUSH else (0, 0)
        assert bench.model.top() == expected, "first operation after reset not seen by the model"
    await bench.run(200_000)
    require(bench, "reset", 3)
    require(bench, "pop_empty")


@cocotb.test()
async def test_disabled_stack(dut):
    """Blocks with the stack disabled push and pop nothing in s2, restore
    their snapshot with no operation, and leave the committed stack alone.
    Commits with training off still update the committed stack."""
    knobs = Knobs(diverge_rate=0.12, wrong_redirect_rate=0.05, replay_rate=0.01, ras_off_rate=0.25,
                  untrain_rate=0.3, resolve_delay=(2, 20))
    bench = await run_stream(dut, 10, random_ops(rng_for(10), 2000, weights=(3, 3, 3, 1)), knobs)
    require(bench, "disabled_s2_op", 200)
    require(bench, "disabled_restore_op", 10)
    require(bench, "disabled_commit_op", 200)
    require(bench, "pop_empty")
    require(bench, "restore_meets_u2")
