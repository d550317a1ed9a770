# Reset tests of the top level

import cocotb

from model import FTQ_DEPTH, Commit, TakenCfi

from top_bench import CheckFailure
from top_regs import (
    COMMIT_ERRORS,
    CTRL,
    CTRL_ENABLES,
    CTRL_FREEZE,
    CTRL_RESET,
    ERR,
    ERR_COMMIT,
    ERR_COMMIT_SHIFT,
    ID,
    ID_VALUE,
    MAPPED,
    STATUS,
    STATUS_BUSY,
    STATUS_RUNNING,
    CMD,
    CMD_CLEAR,
    counter_lo,
    make_harness,
)


async def first_apb(harness):
    """Every register read from the first cycle out of reset, the first set up in that cycle."""
    release = harness.release_at
    harness.log.info(
        "reset released in cycle %d: APB from cycle %d, redirect and commit from %d",
        release,
        release + 2,
        harness.bench.ready_cycle,
    )
    await harness.run_to(release + 1)
    transfers = [harness.apb.read(ID)] + [harness.apb.read(addr) for addr in MAPPED if addr != ID]
    await harness.complete(*transfers)
    if transfers[0].setup_cycle != release + 2:
        harness.fail(transfers[0].setup_cycle, f"first APB read set up in cycle {transfers[0].setup_cycle}")
    values = {transfer.addr: transfer for transfer in transfers}
    harness.expect(values[ID], ID_VALUE, "ID in the first access after reset")
    harness.expect(values[CTRL], CTRL_RESET, "CTRL after reset")
    harness.expect(values[STATUS], STATUS_BUSY, "STATUS during the sweep")
    harness.expect(values[ERR], 0, "ERR after reset")
    harness.expect(values[counter_lo(COMMIT_ERRORS)], 0, "COMMIT_ERRORS after reset")


async def first_accesses(harness, rng):
    """An access on every port in the first cycle that it can be taken after reset."""
    await first_apb(harness)
    log = harness.log
    ready = harness.bench.ready_cycle

    # Start and a dropped commit in the first ready cycle, the first request taken at once
    harness.hold_start = False
    idx = rng.randrange(FTQ_DEPTH)
    harness.inject(ready, "commit", lambda: Commit(idx, rng.getrandbits(16), TakenCfi()))
    harness.force_ready.update({ready + 2})

    # Commits in the last cycles of the sweep, which must not be taken
    for cycle in range(ready - 4, ready):
        harness.inject(cycle, "commit", lambda: Commit(rng.randrange(FTQ_DEPTH), 0, TakenCfi()))
    last = await harness.read_at(STATUS, ready - 1)
    first = await harness.read_at(STATUS, ready + 1)
    harness.expect(last, STATUS_BUSY, "STATUS in the last cycle of the sweep")
    harness.expect(first, STATUS_RUNNING, "STATUS in the cycle after the start")
    await harness.run_to(ready + 3)
    if harness.start_cycle != ready:
        raise CheckFailure(f"start taken in cycle {harness.start_cycle}, not in the first ready cycle {ready}")
    if harness.first_request_cycle != ready + 2:
        raise CheckFailure(
            f"first fetch request taken in cycle {harness.first_request_cycle}, expected {ready + 2}"
        )
    error = await harness.read(ERR)
    count = await harness.read(counter_lo(COMMIT_ERRORS))
    harness.expect(error, ERR_COMMIT | idx << ERR_COMMIT_SHIFT, "ERR after a commit in the first ready cycle")
    harness.expect(count, 1, "COMMIT_ERRORS after a commit in the first ready cycle")
    log.info("first accesses done: start in cycle %d, first request taken in cycle %d", ready, ready + 2)


async def reset_now(harness, rng, in_transfer):
    """Assert reset and release it, with APB transfers during reset when asked.

    The transfer in flight when reset is asserted is in its access phase. The
    one set up during reset waits for a ready that must not come, and is
    dropped before the release.
    """
    if in_transfer:
        await harness.complete(*harness.pending())
        harness.apb.write(CTRL, CTRL_ENABLES)
        await harness.run(1)
    await harness.assert_reset()
    if in_transfer:
        harness.apb.read(ID)
        await harness.run(rng.randint(2, 4))
        harness.apb.reset()
    else:
        await harness.run(rng.randint(0, 3))
    await harness.release()


@cocotb.test()
async def reset_first_access(dut):
    """Resets in mid-traffic, each followed by an access on every port in its first cycle."""
    harness, config, rng = make_harness(dut)
    await harness.power_on()
    cycles = config["cycles"]
    for round in range(4):
        await first_accesses(harness, rng)

        # Traffic that leaves state for the reset to clear
        await harness.random_registers(rng, rng.randint(cycles // 10, cycles // 6), rate=0.4)
        await harness.write(CTRL, CTRL_ENABLES | CTRL_FREEZE)
        await harness.run(rng.randint(1, 50))
        dut._log.info("round %d: reset in mid-traffic in cycle %d", round, harness.cycle + 1)
        await reset_now(harness, rng, in_transfer=round % 2 == 1)
    await first_accesses(harness, rng)
    await harness.random_registers(rng, cycles // 4)
    await harness.drain()
    harness.finish()
    harness.finish_registers()


@cocotb.test()
async def reset_in_sweep(dut):
    """Resets during the sweep, before the start and just after it."""
    harness, config, rng = make_harness(dut)
    harness.hold_start = True
    await harness.power_on()
    bench = harness.bench

    dut._log.info("reset in the middle of the sweep after CTRL is written")
    await harness.run(20)
    await harness.write(CTRL, 0)
    await harness.write(CMD, CMD_CLEAR)
    await harness.run(rng.randint(0, 400))
    await reset_now(harness, rng, in_transfer=True)
    await first_apb(harness)

    dut._log.info("reset before the start, with an error recorded and the enables off")
    harness.hold_start = True
    await harness.run_to(bench.ready_cycle + 4)
    harness.inject(harness.cycle + 2, "commit", lambda: Commit(rng.randrange(FTQ_DEPTH), 0, TakenCfi()))
    await harness.write(CTRL, CTRL_FREEZE)
    await harness.run(4)
    await reset_now(harness, rng, in_transfer=False)
    await first_accesses(harness, rng)

    dut._log.info("reset with the first blocks of the start in flight")
    await harness.run(rng.randint(1, 6))
    await reset_now(harness, rng, in_transfer=False)
    await first_accesses(harness, rng)
    await harness.random_registers(rng, config["cycles"])
    await harness.drain()
    harness.finish()
    harness.finish_registers()
