"""DMA load rates under a read latency that changes from burst to burst"""

import os
import random

import cocotb

from dma_bench import AxiMemory, Bench, make_desc
from test_dma import MEM_BASE, fill_images, run_and_check

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
R_STALL = 0.1

# The requirements size 32 reads for 400-cycle latency at full port rate, and
# 32 reads of 32 beats cover 400 cycles at one beat a cycle, so a latency of at
# most 400 cycles leaves the port at its rate less the R stalls (0.9 beats per
# cycle here). The floors are the rates the DMA reached at seed 43 with only its
# 32 read IDs as the read limit, less 0.02, from first to last R beat.
RATE_CASES = [
    # name, lowest and highest latency, bytes, descriptors, floor
    ("load aligned 256 KiB, latency 0 to 400", 0, 400, 256 << 10, 1, 0.894 - 0.02),
    ("load 4 KiB, 64 descriptors, latency 0 to 400", 0, 400, 4096, 64, 0.836 - 0.02),
    ("load aligned 256 KiB, latency 200 to 400", 200, 400, 256 << 10, 1, 0.907 - 0.02),
    ("load 4 KiB, 64 descriptors, latency 200 to 400", 200, 400, 4096, 64, 0.691 - 0.02),
]


def say(dut, text):
    dut._log.info(text)


class SpreadMemory(AxiMemory):
    """AXI memory whose read latency is drawn per burst, uniform between two bounds."""

    def __init__(self, dut, mem, rng, **options):
        super().__init__(dut, mem, rng, **options)
        self.low = 0
        self.high = 0

    def _take_ar(self, cycle):
        super()._take_ar(cycle)
        self.reads[-1]["due"] = cycle + self.rng.randint(self.low, self.high)


def loads(nbytes, count, base):
    return [make_desc(True, mem_addr=MEM_BASE + base + index * nbytes, spm_addr=base + index * nbytes,
                      bytes=nbytes) for index in range(count)]


@cocotb.test()
async def latency_spread(dut):
    """Aligned loads keep the port busy when each burst has its own latency, with the data checked."""
    bench = Bench(dut, SEED, axi={"read_latency": 0, "write_latency": 0, "r_stall": R_STALL, "interleave": True})
    bench.axi = SpreadMemory(dut, bench.mem, bench.rng, read_latency=0, write_latency=0, r_stall=R_STALL,
                             interleave=True)
    await bench.start()
    rng = random.Random(SEED + 1)
    fill_images(bench, rng, mem_span=1 << 20)
    axi = bench.axi
    rows = []
    for name, low, high, nbytes, count, floor in RATE_CASES:
        axi.low, axi.high = low, high

        # Settle the read limit on this latency first
        await run_and_check(bench, loads(64 << 10, 1, 512 << 10), f"{name}, warm-up")

        axi.first_r = axi.last_r = None
        axi.r_beats = 0
        start = bench.cycle
        await run_and_check(bench, loads(nbytes, count, 0), name)
        rate = axi.r_beats / (axi.last_r - axi.first_r + 1)
        overall = axi.r_beats / (bench.cycle - start)
        rows.append((name, axi.r_beats, rate, overall, floor))
        say(dut, f"rate: {name}: {axi.r_beats} beats, {rate:.3f} beats/cycle from first to last beat, "
                 f"{overall:.3f} including latency, floor {floor:.3f}")

    say(dut, f"rate table (R stalls {R_STALL:.0%}, ready bursts in any order):")
    for name, beats, rate, overall, floor in rows:
        say(dut, f"  {name:<48} {beats:>6} beats  {rate:.3f}  {overall:.3f}  floor {floor:.3f}")
    low = [f"{name} at {rate:.3f}" for name, _, rate, _, floor in rows if rate < floor]
    assert not low, "below the floor: " + "; ".join(low)
