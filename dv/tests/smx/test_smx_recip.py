"""Reciprocal against exact rounding, with enable stalls."""

import random

import cocotb
import numpy as np

import smx_rows_ref as ref
from smx_rows_bench import PipeBench, f32

RECIP_LAT = 8
SEED_INDEX_BITS = 7


def special_cases():
    cases = []
    for sign in (0, 0x80000000):
        for bits in (
            0x00000000, 0x00000001, 0x007FFFFF, 0x00400000,
            0x00800000, 0x00FFFFFF, 0x00800001,
            0x7E7FFFFF, 0x7E000000, 0x7E800000, 0x7E800001, 0x7F000000, 0x7F7FFFFF,
            ref.POS_INF, 0x7F800001, 0x7FC00000, 0x7FFFFFFF, 0x7FA00000,
            f32(1.0), f32(2.0), f32(0.5), f32(3.0), f32(1.5), f32(0.1), f32(7.0),
        ):
            cases.append(sign | bits)
        # Every power of two in range
        for field in range(1, 256):
            cases.append(sign | (field << 23))
    return cases


def significand_cases(fracs, rng):
    return [(rng.getrandbits(1) << 31) | (rng.randint(1, 252) << 23) | int(f) for f in fracs]


def near_ties(count):
    """Significands whose reciprocal lies closest to a rounding tie, on both sides."""
    m = np.arange(1 << 23, 1 << 24, dtype=np.int64)
    quotient = (1 << 48) // m
    remainder = (1 << 48) - quotient * m
    # 2^47 / M is a tie plus remainder / 2M when the quotient is odd, and a tie minus
    # (M - remainder) / 2M when it is even
    distance = np.where(quotient & 1, remainder, m - remainder)
    nearest = np.argsort(distance, kind="stable")[:count]
    return m[nearest] - (1 << 23), int(distance[nearest[-1]])


def segment_edges():
    fracs = []
    step = 1 << (23 - SEED_INDEX_BITS)
    for index in range(1 << SEED_INDEX_BITS):
        start = index * step
        fracs += [start, start + 1, start + step - 1, start + step // 2]
    return fracs


async def run_cases(dut, cases, stall, gap):
    bench = PipeBench(dut, RECIP_LAT, dut.recip_valid_r0, dut.recip_valid_r8, stall, gap)
    await bench.start()
    rng = random.Random(random.getrandbits(32))
    items = [(d, rng.getrandbits(8)) for d in cases]

    def drive(item):
        dut.recip_d_r0.value = item[0]
        dut.recip_tag_r0.value = item[1]

    def scramble():
        dut.recip_d_r0.value = rng.getrandbits(32)
        dut.recip_tag_r0.value = rng.getrandbits(8)

    def sample():
        return int(dut.recip_value_r8.value), int(dut.recip_tag_r8.value)

    failures = []

    def check(item, output, index):
        d, tag = item
        want = ref.recip(d)
        if output != (want, tag):
            failures.append(
                f"case {index}: 1 / {d:#010x} gave {output[0]:#010x} tag {output[1]:#x}, "
                f"expected {want:#010x} tag {tag:#x}"
            )

    done = await bench.run(items, drive, scramble, sample, check)
    for line in failures[:20]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} of {done} reciprocals differ from exact rounding"
    dut._log.info("%d reciprocals match exact rounding", done)


@cocotb.test()
async def recip_special(dut):
    """NaN, zeros, subnormals, the 2^-126 and 2^126 bounds, infinities and powers of two."""
    cases = special_cases()
    dut._log.info("running %d special reciprocals", len(cases))
    await run_cases(dut, cases, stall=0.3, gap=0.2)


@cocotb.test()
async def recip_random(dut):
    """Random significands over the whole normal range."""
    rng = random.Random(random.getrandbits(32))
    fracs = [rng.getrandbits(23) for _ in range(60000)]
    cases = significand_cases(fracs, rng)
    dut._log.info("running %d random reciprocals", len(cases))
    await run_cases(dut, cases, stall=0.1, gap=0.05)


@cocotb.test()
async def recip_ties(dut):
    """Significands next to rounding ties and at the edges of the seed segments."""
    rng = random.Random(random.getrandbits(32))
    ties, farthest = near_ties(8000)
    dut._log.info("taking significands within %d / 2M of a tie", farthest)
    fracs = list(ties) + segment_edges() + [0, (1 << 23) - 1]
    cases = significand_cases(fracs, rng)
    dut._log.info("running %d reciprocals next to ties and segment edges", len(cases))
    await run_cases(dut, cases, stall=0.1, gap=0.05)
