"""DMA abort at every cycle of a descriptor's start, so that it meets each walk state."""

import os
import random

import cocotb

from dma_bench import Bench, make_desc
from test_dma import MEM_BASE, disjoint_batch, fill_images, run_and_check, say

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


@cocotb.test()
async def abort_states(dut):
    """Abort 0 to 15 cycles after a strided and a contiguous descriptor are offered."""
    bench = Bench(dut, SEED, axi={"read_latency": 40, "write_latency": 20}, spm_stall=0.1)
    await bench.start()
    rng = random.Random(SEED)
    fill_images(bench, rng)
    shapes = {
        "strided": dict(bytes=96, rows=3, planes=2, mem_row_stride=256, mem_plane_stride=2048,
                        spm_row_stride=128, spm_plane_stride=1024),
        "contiguous": dict(bytes=64, rows=2, planes=2, mem_row_stride=64, mem_plane_stride=128,
                           spm_row_stride=64, spm_plane_stride=128),
    }
    for name, shape in shapes.items():
        for delay in range(16):
            load = delay % 2 == 0
            bench.submit(make_desc(load, mem_addr=MEM_BASE + 0x40 * delay, spm_addr=0x100 * delay,
                                   **shape), delay)
            await bench.run(delay)
            await bench.abort_and_wait()
            say(dut, f"{name} {'load' if load else 'store'} aborted {delay} cycles after it was offered")

        # Check that the DMA runs cleanly after the last abort
        await run_and_check(bench, disjoint_batch(rng, 3, region=1 << 14), f"after {name} aborts")
