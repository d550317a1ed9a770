# Short traces on the design with CTRL as given

import os
from pathlib import Path

import cocotb

from model.control import CTRL_ITP_EN, CTRL_LOOP_EN
from top_accuracy import ACCURACY_KNOBS, CYCLES_PER_INSTRUCTION, AccuracyBench, write_ctrl, write_figures
from top_bench import CheckFailure
from top_cases import Harness, required
from top_program import Program
from traces import LOOKAHEAD, read_trace


@cocotb.test()
async def short_trace_ctrl(dut):
    """Mispredictions over a recorded trace, with CTRL written during the sweep after reset."""
    trace = Path(os.environ["TOP_TRACE"])
    seed = int(os.environ["TOP_SEED"])
    ctrl = int(os.environ["TOP_CTRL"], 0)
    stream = read_trace(trace)
    program = Program(stream.name, {}, {}, stream.pc[0])
    bench = AccuracyBench(program, seed, ACCURACY_KNOBS, dut._log, stream)
    target = len(stream) - LOOKAHEAD
    if target <= 0:
        raise CheckFailure(f"trace {trace.name} is shorter than the {LOOKAHEAD} instructions of lookahead")
    dut._log.info(
        "accuracy of trace %s: %d instructions, %d to commit, seed %d, CTRL %#x",
        stream.name,
        len(stream),
        target,
        seed,
        ctrl,
    )
    harness = Harness(dut, bench)
    await harness.power_on()
    await write_ctrl(harness, ctrl)

    # Run until the trace is committed up to the lookahead
    limit = harness.cycle + CYCLES_PER_INSTRUCTION * target + 1000
    while bench.backend.commit_position < target:
        if harness.cycle >= limit:
            raise CheckFailure(
                f"cycle {harness.cycle}: only {bench.backend.commit_position} of {target} instructions committed"
            )
        await harness.run(1)
    await harness.drain()
    harness.finish(required())

    # Check that no disabled part gave a prediction
    figures = bench.figures()
    figures["trace"] = trace.name
    figures["ctrl"] = ctrl
    if not ctrl & CTRL_LOOP_EN and figures["loop_overrides"]:
        raise CheckFailure(f"{figures['loop_overrides']} slots took the loop prediction with LOOP_EN clear")
    if not ctrl & CTRL_ITP_EN and figures["itp_provided"]:
        raise CheckFailure(f"{figures['itp_provided']} blocks took the ITP target with ITP_EN clear")
    write_figures(dut, figures)
