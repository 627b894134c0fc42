"""DMA corner tests: trips past the trip timer, and a descriptor taken as an error arrives"""

import os
import random

import cocotb

from dma_bench import AxiMemory, is_load, make_desc
from model.memory import RESP_OKAY, RESP_SLVERR
from test_dma_stress import (
    MEM_BASE,
    READ_CAP_MAX,
    READ_CAP_MARGIN,
    AbortWatch,
    Expect,
    Stream,
    describe,
    fill,
    make_bench,
)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# The trip timer holds trips of up to 1,023 cycles, so this latency runs it into its top
LONG_LATENCY = 1100
TRIP_TIMER_MAX = 1023


def say(dut, text):
    dut._log.info(text)


@cocotb.test()
async def long_trip(dut):
    """A read latency past the trip timer keeps the read cap at its largest value, with the data checked."""
    rng = random.Random(SEED)
    axi = {"read_latency": 0, "write_latency": 0, "interleave": True}
    bench = make_bench(dut, SEED, axi, spm_stall=0.0, read_max=0, write_max=0)
    await bench.start()
    fill(bench, rng)
    watch = AbortWatch(dut)
    watch.start()
    expect = Expect(bench)
    memory = bench.axi
    memory.fixed = LONG_LATENCY

    # Give each descriptor its own 8 KiB region, so that the memory tells their bursts apart
    memory.region = lambda addr: addr >> 13
    count = 128
    stream = Stream(bench, expect, watch)
    stream.add([make_desc(True, mem_addr=MEM_BASE + (index << 13) + rng.randint(0, 63),
                          spm_addr=(index << 13) + rng.randint(0, 63), bytes=4096) for index in range(count)])
    start = bench.cycle
    await stream.finish(limit=200_000)
    defined = expect.compare(f"latency {LONG_LATENCY}")
    say(dut, f"{count} loads done in {bench.cycle - start} cycles, {defined} defined scratchpad bytes match the model")

    # Check every timed trip ran the timer to its top, and that a group of eight trips ended
    trips = [trip for _, trip in memory.trips]
    assert min(trips) > TRIP_TIMER_MAX, f"shortest trip {min(trips)} cycles, within the trip timer"
    assert bench.cycle - start > 9 * LONG_LATENCY, f"stream ended after {bench.cycle - start} cycles, before a group of trips"

    # Check the cap stayed at its largest value. A timer that wrapped would time these trips at
    # about 80 cycles, which gives a cap near 150.
    entries = memory.ar_beats
    late = entries[len(entries) // 4:]
    settled = [beats for _, beats, alone in late if not alone]
    late_peak = max(settled, default=0)
    floor = READ_CAP_MAX - READ_CAP_MARGIN
    say(dut, f"trips {min(trips)} to {max(trips)} cycles, {len(entries)} bursts, "
             f"up to {late_peak} read beats in flight behind an older descriptor after the first quarter "
             f"(floor {floor}, cap {READ_CAP_MAX})")
    assert settled, "no burst behind an older descriptor after the first quarter"
    assert late_peak >= floor, f"at most {late_peak} read beats in flight behind an older descriptor, below {floor}"
    assert not watch.violations, "; ".join(watch.violations[:6])


class ErrorMemory(AxiMemory):
    """AXI memory that notes the cycle of each R beat and B response with an error."""

    def __init__(self, dut, mem, rng, **options):
        super().__init__(dut, mem, rng, **options)
        self.error_cycles = []

    def sample(self, cycle):
        beat = self.r_beat
        if beat is not None and beat[2] != RESP_OKAY and int(self.dut.m_axi_rready.value):
            self.error_cycles.append(cycle)
        if self.b_beat is not None and self.b_beat[2] != RESP_OKAY and int(self.dut.m_axi_bready.value):
            self.error_cycles.append(cycle)
        super().sample(cycle)


def refill(desc, slot, side):
    """A descriptor that defines the destination of desc again, from a region of its own."""
    if is_load(desc):
        return make_desc(True, mem_addr=MEM_BASE + 0x180000 + side * 0x40000 + slot * 0x1000, spm_addr=desc.spm_addr,
                         bytes=desc.bytes)
    return make_desc(False, mem_addr=desc.mem_addr, spm_addr=0xC0000 + side * 0x18000 + slot * 0x800, bytes=desc.bytes)


@cocotb.test()
async def error_meets_take(dut):
    """A descriptor offered 0 to 11 cycles after a read or write error issues nothing and reports no done."""
    rng = random.Random(SEED)
    axi = {"read_latency": 30, "write_latency": 20, "interleave": False}
    bench = make_bench(dut, SEED, axi, spm_stall=0.0, read_max=0, write_max=0)
    bench.axi = ErrorMemory(dut, bench.mem, bench.rng, **axi)
    await bench.start()
    fill(bench, rng)
    expect = Expect(bench)
    failures = []
    trials = 0
    for failing_load in (True, False):
        for load in (True, False):
            for delay in range(12):
                kind = "read" if failing_load else "write"
                label = f"{'load' if load else 'store'} offered {delay} cycles after a {kind} error"
                slot = trials
                trials += 1

                # Make the first beat line of a one-burst descriptor fail
                failing = make_desc(failing_load, mem_addr=MEM_BASE + slot * 0x1000 + rng.randint(0, 63),
                                    spm_addr=slot * 0x1000 + rng.randint(0, 63), bytes=rng.randint(200, 1900))
                line = (failing.mem_addr // 64) * 64
                for mem in (bench.mem, expect.mem):
                    mem.errors.clear()
                    mem.add_error(line, line + 64, resp=RESP_SLVERR, on_read=failing_load, on_write=not failing_load)
                later = make_desc(load, mem_addr=MEM_BASE + 0x100000 + slot * 0x1000 + rng.randint(0, 63),
                                  spm_addr=0x80000 + slot * 0x1000 + rng.randint(0, 63), bytes=rng.randint(64, 1000))

                # Start the failing descriptor, then offer the later one a set number of cycles after the error
                dones = len(bench.dones)
                bench.axi.error_cycles.clear()
                bench.submit(failing, 0)
                for _ in range(2000):
                    await bench.step()
                    if bench.axi.error_cycles:
                        break
                assert bench.axi.error_cycles, f"{label}: no error response"
                await bench.run(delay)
                bench.submit(later, 1)
                await bench.run(300)

                # Compare with the rules of an error: one error done, and nothing of the later descriptor
                taken = not bench.commands
                seen = [(done["index"], done["error"]) for done in bench.dones[dones:]]
                lo, hi = later.mem_addr, later.mem_addr + later.bytes
                late_ar = sum(1 for addr, _ in bench.axi.ar_log if lo <= addr < hi)
                late_aw = sum(1 for addr, _ in bench.axi.aw_log if lo <= addr < hi)
                problems = []
                if seen != [(0, 1)]:
                    problems.append(f"dones {seen}, expected only the error done of the failing descriptor")
                if late_ar or late_aw:
                    problems.append(f"{late_ar} AR and {late_aw} AW of the later descriptor")
                await bench.abort_and_wait()
                expect.drop(failing)
                expect.drop(later)
                expect.compare(label)
                state = "taken" if taken else "not taken"
                if problems:
                    failures.append(f"{label} ({describe(later)}, {state}): " + "; ".join(problems))
                    say(dut, f"{label}: {state}, FAILED: " + "; ".join(problems))
                else:
                    say(dut, f"{label}: {state}, nothing issued or done after the error")

                # Check the next job defines both destinations again and matches the model
                for mem in (bench.mem, expect.mem):
                    mem.errors.clear()
                stream = Stream(bench, expect, None)
                stream.add([refill(failing, slot, 0), refill(later, slot, 1)])
                await stream.finish()
                expect.compare(f"{label}, next job")
    assert not failures, f"{len(failures)} of {trials} offers broke the error rules: " + "; ".join(failures[:4])
