"""Pair merge against the reference arithmetic, with enable stalls."""

import random

import cocotb

import smx_rows_ref as ref
from smx_rows_bench import PipeBench, encode_pair, decode_pair, f32, random_d, random_pair, show_pair

MERGE_LAT = 4
FLT_MAX = 0x7F7FFFFF


def directed_cases():
    one = f32(1.0)
    cases = [
        # Identity and -Inf maxima
        (ref.EMPTY, ref.EMPTY),
        (ref.EMPTY, (3, f32(1.5))),
        (ref.EMPTY, (3, 0x80000000)),
        (ref.EMPTY, (-7, ref.QNAN | 0x1234)),
        (("-inf", 0x80000000), ("-inf", 0x80000000)),
        (("-inf", f32(5.0)), ("-inf", f32(2.0))),
        (("-inf", ref.QNAN), (2, one)),
        (("-inf", ref.POS_INF), (2, one)),
        # Special maxima
        (("nan", 0), (2, one)),
        (("nan", 0), ("+inf", ref.QNAN)),
        (("+inf", ref.QNAN), ref.EMPTY),
        (("+inf", ref.QNAN), (ref.M_LIMIT, one)),
        (("+inf", ref.QNAN), ("+inf", ref.QNAN)),
        # Special normalizers behind the maximum
        ((2, 0xFFC01234), (5, one)),
        ((2, ref.POS_INF), (5, one)),
        ((2, ref.NEG_INF), (2, ref.POS_INF)),
        ((-ref.M_LIMIT, ref.NEG_INF), (ref.M_LIMIT, one)),
        # Equal maxima
        ((4, one), (4, one)),
        ((4, f32(1.5)), (4, f32(-1.5))),
        ((4, 0x80000000), (4, 0x80000000)),
        ((4, 0x80000000), (4, 0)),
        ((ref.M_LIMIT, f32(3.0)), (ref.M_LIMIT, f32(-1.0))),
        ((-ref.M_LIMIT, one), (-ref.M_LIMIT, one)),
        # Subnormal and negative normalizers
        ((3, 0x00000001), (3, 0x00000001)),
        ((3, 0x007FFFFF), (3, 0x00000001)),
        ((3, 0x807FFFFF), (3, 0x00000002)),
        ((0, 0x00400000), (1, 0x80000000)),
        ((0, 0x00400000), (1, 0)),
        ((5, f32(-3.0)), (5, one)),
        ((4, f32(-3.0)), (5, one)),
        # Rounding to nearest even
        ((0, one), (0, f32(2.0**-24))),
        ((0, f32(1.0 + 2.0**-23)), (0, f32(2.0**-24))),
        ((0, one), (-24, one)),
        ((0, f32(1.0 + 2.0**-23)), (-24, one)),
        ((0, one), (-25, f32(1.5))),
        ((0, f32(-1.0)), (-24, one)),
        # Overflow and the largest values
        ((1, FLT_MAX), (1, FLT_MAX)),
        ((1, FLT_MAX), (1, f32(2.0**103))),
        ((1, FLT_MAX), (1, f32(2.0**104))),
        ((0, FLT_MAX), (1, 0)),
        ((0, FLT_MAX), (-ref.M_LIMIT, FLT_MAX)),
        ((-ref.M_LIMIT, one), (ref.M_LIMIT, one)),
        ((0, one), (300, 0)),
    ]
    # The flush boundary: shifted to exponent field 1 is kept, one further becomes zero
    for field in (1, 2, 23, 24, 100, 127, 200, 254):
        d = (field << 23) | 0x2AAAAA
        for shift in (field - 1, field, field + 1):
            if shift < 1:
                continue
            cases.append(((0, d), (shift, 0)))
            cases.append(((0, d | 0x80000000), (shift, 0x80000000)))
            cases.append(((7, d), (7 + shift, 0x00000001)))
    # Both orders of every case
    return cases + [(b, a) for a, b in cases]


def boundary_cases(rng, count):
    """Random pairs whose shift lands next to the flush boundary of their normalizer."""
    cases = []
    for _ in range(count):
        field = rng.randint(1, 254)
        d = (rng.getrandbits(1) << 31) | (field << 23) | rng.getrandbits(23)
        shift = max(1, field + rng.randint(-2, 1))
        base = rng.randint(-ref.M_LIMIT, ref.M_LIMIT - shift)
        other = random_d(rng, typical=0.3)
        cases.append(((base, d), (base + shift, other)))
    return cases


async def run_cases(dut, cases, stall, gap):
    bench = PipeBench(dut, MERGE_LAT, dut.merge_valid_m0, dut.merge_valid_m4, stall, gap)
    await bench.start()
    rng = random.Random(random.getrandbits(32))
    tags = [rng.getrandbits(8) for _ in cases]
    items = list(zip(cases, tags))

    def drive(item):
        (a, b), tag = item
        dut.merge_a_m0.value = encode_pair(a)
        dut.merge_b_m0.value = encode_pair(b)
        dut.merge_tag_m0.value = tag

    def scramble():
        dut.merge_a_m0.value = rng.getrandbits(59)
        dut.merge_b_m0.value = rng.getrandbits(59)
        dut.merge_tag_m0.value = rng.getrandbits(8)

    def sample():
        return decode_pair(int(dut.merge_sum_m4.value)), int(dut.merge_tag_m4.value)

    failures = []

    def check(item, output, index):
        (a, b), tag = item
        got, got_tag = output
        want = ref.merge(a, b)
        ok = got_tag == tag and got[1] == want[1] and got[0] == want[0]
        if not ok:
            failures.append(
                f"case {index}: {show_pair(a)} + {show_pair(b)} gave {show_pair(got)} "
                f"tag {got_tag:#x}, expected {show_pair(want)} tag {tag:#x}"
            )

    done = await bench.run(items, drive, scramble, sample, check)
    for line in failures[:20]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} of {done} merges differ from the reference"
    dut._log.info("%d merges match the reference", done)


@cocotb.test()
async def merge_directed(dut):
    """Specials, the identity, equal maxima, flushes, subnormals, rounding and overflow."""
    cases = directed_cases()
    dut._log.info("running %d directed merges", len(cases))
    await run_cases(dut, cases, stall=0.3, gap=0.2)


@cocotb.test()
async def merge_random(dut):
    """Random pairs of every class and pairs at the flush boundary."""
    rng = random.Random(random.getrandbits(32))
    cases = [(random_pair(rng), random_pair(rng)) for _ in range(3000)]
    cases += [(random_pair(rng, spread=3), random_pair(rng, spread=3)) for _ in range(1500)]
    cases += boundary_cases(rng, 1500)
    rng.shuffle(cases)
    dut._log.info("running %d random merges", len(cases))
    await run_cases(dut, cases, stall=0.2, gap=0.1)
