"""VQ abort at every cycle of a descriptor's start, so that it meets each sequencer state."""

import os

import cocotb
import numpy as np

from test_vq import (
    TRAINING,
    column_case,
    fill_fp32,
    log,
    quant_desc,
    quant_source,
    rowscale_case,
    run_and_compare,
    smx_fill,
    smx_layout,
    vec_desc,
    vec_fill,
)
from vq_bench import Bench

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


@cocotb.test()
async def abort_states(dut):
    """Abort 0 to 23 cycles after a VEC, a QUANT, a SOFTMAX, a row-scaled VEC and, in training, a
    column QUANT are offered."""
    bench = Bench(dut, seed=SEED, stall=0.2)
    await bench.start()
    rng = np.random.default_rng(SEED)

    cases = []
    vec = vec_desc(7, 6, 40, 0xA0000)
    vec_fill(bench, rng, vec, special=False)
    cases.append(("VEC", vec))
    quant = quant_desc(2, 4, 64, 0x70000, 0x78000, 0x7C000)
    fill_fp32(bench.spm, quant.src_addr, quant.src_pitch, quant_source(rng, 4, 64))
    cases.append(("QUANT", quant))
    softmax, _ = smx_layout(0x20000, 5, 40, fmt=2, init=0)
    smx_fill(bench, rng, softmax)
    cases.append(("SOFTMAX", softmax))
    scaled = rowscale_case(bench, rng, 7, 40, 20, 0xB0000, 2, special=False)
    cases.append(("row-scaled VEC with residual", scaled))
    if TRAINING:
        column, source = column_case(rng, 3, 40, 20, 0x00000, stochastic=True)
        fill_fp32(bench.spm, column.src_addr, column.src_pitch, source)
        cases.append(("column QUANT", column))

    for name, desc in cases:
        for delay in range(24):
            bench.submit(desc, 1)
            await bench.run(delay)
            await bench.abort_and_wait()
            log(dut, f"{name} aborted {delay} cycles after it was offered, idle at cycle {bench.cycle}")

    # Check that the engine runs cleanly after the aborts
    desc = quant_desc(5, 3, 100, 0x90000, 0x98000, 0x9C000)
    fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, quant_source(rng, 3, 100))
    bench.dones.clear()
    await run_and_compare(dut, bench, [desc], training=bool(TRAINING))
    log(dut, "QUANT after the aborts matches the model")
