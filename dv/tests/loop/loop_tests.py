"""Loop predictor unit tests. Every expected value comes from loop_ref."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from loop_drivers import Oracle, PipelineDriver, Program, RandomDriver
from loop_harness import CycleInputs, Final, LoopHarness, Lookup, Restore
from loop_ports import CFI_COND, BtbSlot, Update
from loop_ref import COUNT_MAX, branch_pc, loop_tag

CLOCK_NS = 2
SWEEP_CYCLES = 16
PROGRESS_EVERY = 5000


async def start(dut, salt):
    seed = cocotb.RANDOM_SEED + salt
    dut._log.info(f"seed {seed}")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    harness = LoopHarness(dut, dut._log.info)
    await FallingEdge(dut.clk_i)
    await harness.reset()
    await sweep(harness, SWEEP_CYCLES)
    return harness, random.Random(seed)


async def sweep(harness, cycles):
    for _ in range(cycles):
        await harness.cycle(CycleInputs(sweep=True))


async def run(harness, driver, cycles, label):
    for count in range(1, cycles + 1):
        await driver.step()
        if count % PROGRESS_EVERY == 0:
            harness.log(f"{label}: {count} of {cycles} cycles, {dict(harness.cover)}")


def report(harness, minimums):
    harness.log(f"coverage {dict(harness.cover)}")
    short = {name: (harness.cover[name], least) for name, least in minimums.items() if harness.cover[name] < least}
    assert not short, f"stimulus fell short (seen, needed): {short}"


PROGRAM_MINIMUMS = {
    "commits": 2000,
    "allocations": 20,
    "train_hits": 500,
    "s1_confident": 300,
    "s2_confident_update": 200,
    "override_right": 100,
    "override_beat_tage": 30,
    "restore": 100,
    "restore_applied_slots": 50,
    "mispredicts": 80,
    "replays": 5,
    "s2_overrides": 100,
}


async def program_test(dut, salt, cycles, **options):
    harness, rng = await start(dut, salt)
    program = Program(rng)
    driver = PipelineDriver(harness, rng, program, Oracle(rng.randrange(1 << 30)), **options)
    await run(harness, driver, cycles, "program")
    return harness


@cocotb.test()
async def test_program_loops(dut):
    """Nested and top-tested loops predicted through s1 to s3, with wrong paths and redirects."""
    harness = await program_test(dut, 11, 24000)
    report(harness, PROGRAM_MINIMUMS)


@cocotb.test()
async def test_program_short_trips(dut):
    """Short trip counts and late redirects, so restores meet many speculative updates."""
    harness, rng = await start(dut, 23)
    program = Program(rng, chunks=16, trips=(0, 1, 2, 3, 4))
    driver = PipelineDriver(harness, rng, program, Oracle(rng.randrange(1 << 30)), redirect_delay=(6, 30),
                            replay_rate=0.05, commit_rate=0.4)
    await run(harness, driver, 24000, "short trips")
    report(harness, {**PROGRAM_MINIMUMS, "replays": 20, "voided": 2, "non_branch_redirects": 5})


@cocotb.test()
async def test_random_ports(dut):
    """Every port at random within the stage rules, on a few chunks with aliased tags."""
    harness, rng = await start(dut, 37)
    driver = RandomDriver(harness, rng)
    await run(harness, driver, 30000, "random ports")
    report(harness, {
        "allocations": 500,
        "double_allocation": 10,
        "train_hits": 2000,
        "restore": 500,
        "restore_applied_slots": 200,
        "restore_meets_alloc": 5,
        "forward_changed_hit": 100,
        "s1_confident": 200,
        "s2_confident_update": 100,
        "sweep_cycles": 30,
        "max_valid": 32,
    })


@cocotb.test()
async def test_commits_back_to_back(dut):
    """A commit every cycle, so each one's u1 search meets the u2 write of the one ahead."""
    harness, rng = await start(dut, 41)
    driver = RandomDriver(harness, rng, chunks=4, aliases=4, commit_rate=1.0, redirect_rate=0.0,
                          sweep_rate=0.0, s1_rate=0.3, repeat_rate=0.5)
    await run(harness, driver, 24000, "back-to-back commits")
    report(harness, {"allocations": 1000, "double_allocation": 20, "train_hits": 10000, "max_valid": 32,
                     "forward_changed_hit": 200})


@cocotb.test()
async def test_count_overflow(dut):
    """The committed count reaches 1,023 and the next loop-direction outcome invalidates."""
    harness, rng = await start(dut, 53)
    start_pc = rng.randrange(1 << 33) << 4
    slot = BtbSlot(True, 6, CFI_COND, rng.randrange(1 << 38), 1)
    tag = loop_tag(branch_pc(start_pc, 6))

    def commit(taken, tage_taken):
        return Update(idx=0, cond_mask=1 << 6, cfi_valid=taken, cfi_offset=6 if taken else 0,
                      cfi_kind=CFI_COND if taken else 0, cfi_target=slot.target if taken else 0,
                      end_offset=6 if taken else 15, start_pc=start_pc, btb_slots=(slot, BtbSlot()),
                      tage_taken=(tage_taken, False), used=(False, False), loop_taken=(False, False))

    # An exit that TAGE missed allocates with the loop direction taken
    await harness.cycle(CycleInputs(commit=commit(False, True)))
    await harness.cycle(CycleInputs())
    idx = harness.model.find(tag)
    assert idx is not None and harness.model.entries[idx].direction, "no entry allocated"

    for count in range(COUNT_MAX + 1):
        await harness.cycle(CycleInputs(commit=commit(True, True)))
        if count % 256 == 0:
            harness.log(f"loop-direction commit {count}")
    await harness.cycle(CycleInputs())
    assert harness.model.find(tag) is None, "entry still valid after 1,024 loop-direction outcomes"
    await harness.cycle(CycleInputs())


@cocotb.test()
async def test_spec_count_saturates(dut):
    """The speculative count holds at 1,023 under more loop-direction predictions, in s2 and in a
    restore from a checkpoint taken at the limit, and the next exit clears it."""
    harness, rng = await start(dut, 59)
    start_pc = rng.randrange(1 << 33) << 4
    slot = BtbSlot(True, 6, CFI_COND, rng.randrange(1 << 38), 2)
    commit = Update(idx=0, cond_mask=1 << 6, cfi_valid=False, cfi_offset=0, cfi_kind=0, cfi_target=0,
                    end_offset=15, start_pc=start_pc, btb_slots=(slot, BtbSlot()),
                    tage_taken=(True, False), used=(False, False), loop_taken=(False, False))

    # An exit that TAGE missed allocates with the loop direction taken
    await harness.cycle(CycleInputs(commit=commit))
    await harness.cycle(CycleInputs())
    entry = harness.model.find(loop_tag(branch_pc(start_pc, 6)))
    assert entry is not None and harness.model.entries[entry].direction, "no entry allocated"

    # Count past the limit with one taken prediction per cycle
    lookup = Lookup(start_pc, (slot, BtbSlot()))
    taken = Final((True, False), (True, False))
    await harness.cycle(CycleInputs(s1=lookup))
    for count in range(COUNT_MAX + 16):
        await harness.cycle(CycleInputs(s1=lookup, s2=taken))
        if count % 256 == 0:
            harness.log(f"taken prediction {count}, speculative count {harness.model.entries[entry].spec}")
    await harness.cycle(CycleInputs(s2=taken))
    assert harness.model.entries[entry].spec == COUNT_MAX, "speculative count did not reach its limit"

    # Snapshot the saturated count into checkpoint row 9 and restore it with a taken outcome
    await harness.cycle(CycleInputs(s3_idx=9))
    await harness.cycle(CycleInputs(restore=Restore(9, 6, CFI_COND, True, False)))
    await harness.cycle(CycleInputs())
    assert harness.cover["restore_applied_slots"] == 1, "the restore did not apply the slot"
    assert harness.model.entries[entry].spec == COUNT_MAX, "restored count left its limit"

    # An exit clears the count
    await harness.cycle(CycleInputs(s1=lookup))
    await harness.cycle(CycleInputs(s2=Final((True, False), (False, False))))
    assert harness.model.entries[entry].spec == 0, "exit did not clear the count"
    await harness.cycle(CycleInputs())


@cocotb.test()
async def test_restore_meets_alloc(dut):
    """A restore and an allocation of the same entry in one cycle: the allocation wins."""
    harness, rng = await start(dut, 67)
    start_pc = rng.randrange(1 << 33) << 4
    slot = BtbSlot(True, 4, CFI_COND, rng.randrange(1 << 38), 0)
    other = BtbSlot(True, 9, CFI_COND, rng.randrange(1 << 38), 0)

    def commit(btb, taken, tage_taken, used=False, loop_taken=False):
        return Update(idx=0, cond_mask=1 << btb.offset, cfi_valid=taken, cfi_offset=btb.offset if taken else 0,
                      cfi_kind=CFI_COND if taken else 0, cfi_target=btb.target if taken else 0,
                      end_offset=btb.offset if taken else 15, start_pc=start_pc, btb_slots=(btb, BtbSlot()),
                      tage_taken=(tage_taken, False), used=(used, False), loop_taken=(loop_taken, False))

    lookup = Lookup(start_pc, (slot, BtbSlot()))
    await harness.cycle(CycleInputs(commit=commit(slot, False, True)))
    await harness.cycle(CycleInputs())
    entry = harness.model.find(loop_tag(branch_pc(start_pc, 4)))
    assert entry is not None, "no entry allocated"

    # Count up three times, then snapshot the count into checkpoint row 5
    await harness.cycle(CycleInputs(s1=lookup))
    for _ in range(3):
        await harness.cycle(CycleInputs(s1=lookup, s2=Final((True, False), (True, False))))
    await harness.cycle(CycleInputs(s2=Final((True, False), (True, False))))
    await harness.cycle(CycleInputs(s3_idx=5))
    assert harness.model.entries[entry].spec == 4, "speculative count did not reach 4"

    # A wrong override invalidates the entry
    await harness.cycle(CycleInputs(commit=commit(slot, False, True, used=True, loop_taken=True)))
    await harness.cycle(CycleInputs())
    assert not harness.model.entries[entry].valid, "entry not invalidated"

    # The redirect and an allocating commit, so the restore and the u2 allocation meet
    restore = Restore(5, 4, CFI_COND, True, False)
    await harness.cycle(CycleInputs(restore=restore, commit=commit(other, False, True)))
    await harness.cycle(CycleInputs())
    assert harness.cover["restore_meets_alloc"] == 1, "restore and allocation did not meet"
    assert harness.model.entries[entry].valid and harness.model.entries[entry].spec == 0, \
        "allocation did not take the restored entry"
    await harness.cycle(CycleInputs())


@cocotb.test()
async def test_table_flush(dut):
    """Table flushes in mid-traffic: predictions go on while the sweep clears the table."""
    harness, rng = await start(dut, 79)
    program = Program(rng)
    driver = PipelineDriver(harness, rng, program, Oracle(rng.randrange(1 << 30)))
    for round_index in range(6):
        await run(harness, driver, 3000, f"flush round {round_index}")
        driver.flush(rng.randint(10, 40))
    await run(harness, driver, 3000, "after the last flush")
    report(harness, {"sweep_cycles": 60, "commits": 1500, "s1_confident": 100, "restore": 50,
                     "untrained_commits": 6})


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Resets in mid-traffic, each followed by a lookup and a commit in the first cycle."""
    harness, rng = await start(dut, 97)
    program = Program(rng)
    oracle = Oracle(rng.randrange(1 << 30))
    driver = PipelineDriver(harness, rng, program, oracle)
    commits = RandomDriver(harness, rng)
    for round_index in range(5):
        await run(harness, driver, rng.randint(1500, 3000), f"reset round {round_index}")
        await harness.reset(rng.randint(1, 4))
        await harness.cycle(CycleInputs(s1=commits.random_block(), commit=commits.random_commit()))
        await harness.cycle(CycleInputs())
        driver.restart()
    await run(harness, driver, 2000, "after the last reset")
    report(harness, {"commits": 1500, "s1_confident": 50, "restore": 50})


@cocotb.test()
async def test_disabled_parts(dut):
    """Blocks with the loop predictor disabled miss and train nothing, commits with training off
    change nothing, and a block with TAGE disabled allocates on a wrong bimodal direction."""
    harness, rng = await start(dut, 83)
    program = Program(rng)
    driver = PipelineDriver(harness, rng, program, Oracle(rng.randrange(1 << 30)), loop_off_rate=0.2,
                            tage_off_rate=0.2, untrain_rate=0.1)
    await run(harness, driver, 16000, "disabled parts on a program")
    randoms = RandomDriver(harness, rng, loop_off_rate=0.2, tage_off_rate=0.3, untrain_rate=0.1)
    await run(harness, randoms, 12000, "disabled parts at random")
    report(harness, {
        "commits": 1500,
        "s1_confident": 200,
        "restore": 100,
        "disabled_lookups": 2000,
        "disabled_would_hit": 200,
        "untrained_commits": 300,
        "loop_disabled_commits": 300,
        "tage_disabled_commits": 300,
        "tage_disabled_allocations": 30,
        "allocations": 200,
    })
