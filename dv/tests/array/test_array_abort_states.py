"""Array abort at every cycle of a command's start, so that it meets each walk state."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from array_env import Allocator, ConvCase, Engine, GemmCase, expected_c, place_conv, place_gemm
from model import formats as fm
from test_dv_array import check_c, dims

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


async def abort_after(dut, engine, delay):
    """Hold abort from delay cycles after the command was taken until the engine is idle."""
    await ClockCycles(dut.clk, delay)
    dut.abort.value = 1
    await RisingEdge(dut.clk)
    await engine.wait_idle(5000)
    assert int(dut.idle.value) == 1, "idle dropped while abort is held"
    await RisingEdge(dut.clk)
    dut.abort.value = 0


@cocotb.test()
async def abort_states(dut):
    """Abort 0 to 11 cycles after a GEMM and a CONV are taken, then run a GEMM cleanly."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED)
    rng = np.random.default_rng(SEED)
    alloc = Allocator()
    gemm = GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, 2 * rows, 2 * cols, 128)
    place_gemm(engine.spm, gemm, alloc, rng)
    conv = ConvCase(fm.FMT_E4M3, fm.FMT_E4M3, 24, 7, 6, 10, 3, 3, 2, 1)
    place_conv(engine.spm, conv, alloc, rng)

    for name, case in (("GEMM", gemm), ("CONV", conv)):
        for delay in range(12):
            await engine.issue(delay, case.descriptor())
            await abort_after(dut, engine, delay)
            assert len(engine.done) == 0, f"done reported for an aborted {name}"
            dut._log.info("%s aborted %d cycles after it was taken", name, delay)

    # Check that the engine runs cleanly after the aborts
    case = GemmCase(fm.FMT_MXINT8, fm.FMT_MXINT8, rows + 2, cols + 1, 70)
    place_gemm(engine.spm, case, alloc, rng)
    expected = expected_c(engine.spm, case)
    await engine.issue(20, case.descriptor())
    await engine.wait_done(1, 20000)
    assert engine.done[0][0] == 20
    check_c(dut, engine.spm, case, expected, "GEMM after the aborts")
