"""Row statistics against the reference, with enable stalls."""

import random

import cocotb

import smx_rows_ref as ref
from smx_rows_bench import (
    PAIR_W,
    PipeBench,
    decode_row,
    encode_pair,
    f32,
    random_d,
    random_pair,
    show_pair,
)

ROWEND_LAT = 20
FIELDS = ("m", "m_fp", "d", "alpha", "recip", "invalid")


def random_old_m(rng):
    """An old FP32 maximum: integers, fractions, values past 2^23 and every special."""
    kind = rng.randrange(12)
    if kind < 3:
        return f32(float(rng.randint(-300, 300)))
    if kind == 3:
        return f32(rng.randint(-300, 300) + rng.choice((0.5, 0.25, 0.75, 1e-3, 0.999)))
    if kind == 4:
        return f32(rng.uniform(-1.0, 1.0))
    if kind == 5:
        return f32(rng.choice((2.0**23, -(2.0**23), 2.0**23 - 0.5, -(2.0**23) + 0.5, 2.0**23 + 1,
                               -(2.0**23) - 1, 2.0**24, 1e10, -1e10, 3e38, -3e38)))
    if kind == 6:
        return rng.choice((0, 0x80000000, 1, 0x80000001, 0x007FFFFF, 0x807FFFFF))
    if kind == 7:
        return rng.choice((ref.QNAN, 0xFFC00000, 0x7F800001, ref.POS_INF, ref.NEG_INF))
    if kind == 8:
        return f32(float(rng.randint(-ref.M_LIMIT, ref.M_LIMIT)))
    if kind == 9:
        return f32(rng.uniform(-(2.0**24), 2.0**24))
    return rng.getrandbits(32)


def random_row(rng):
    base = rng.randint(-50, 50)
    parts = []
    for _ in range(4):
        if rng.random() < 0.2:
            parts.append(ref.EMPTY)
        elif rng.random() < 0.8:
            parts.append((base + rng.randint(-3, 0), random_d(rng, 0.9)))
        else:
            parts.append(random_pair(rng))
    pick = rng.random()
    if pick < 0.4:
        old_m = f32(float(base + rng.randint(-40, 3)))
    elif pick < 0.55:
        # alpha next to and inside the subnormal range
        old_m = f32(float(base - rng.randint(120, 155)))
    else:
        old_m = random_old_m(rng)
    return parts, old_m, random_d(rng, 0.6), rng.random() < 0.25


def directed_rows():
    one = f32(1.0)
    empty = [ref.EMPTY] * 4
    rows = [
        # A fully masked row, first tile and later tile
        (empty, 0, 0, True),
        (empty, ref.NEG_INF, 0, False),
        (empty, f32(3.0), f32(2.5), False),
        # The identity partials around one chunk
        ([(5, one), ref.EMPTY, ref.EMPTY, ref.EMPTY], 0, 0, True),
        ([ref.EMPTY, ref.EMPTY, ref.EMPTY, (-5, f32(3.0))], f32(-5.0), f32(1.0), False),
        # Equal maxima everywhere
        ([(2, one), (2, one), (2, one), (2, one)], f32(2.0), f32(4.0), False),
        # The old maximum as a ceiling and at its limits
        ([(0, one)] * 4, f32(-0.5), f32(1.0), False),
        ([(0, one)] * 4, f32(0.5), f32(1.0), False),
        ([(0, one)] * 4, 0x00000001, f32(1.0), False),
        ([(0, one)] * 4, 0x80000001, f32(1.0), False),
        ([(0, one)] * 4, 0x80000000, f32(1.0), False),
        ([(ref.M_LIMIT, one)] * 4, f32(1e10), f32(1.0), False),
        ([(-ref.M_LIMIT, one)] * 4, f32(-1e10), f32(1.0), False),
        ([(3, one)] * 4, f32(2.0**23 + 1), f32(1.0), False),
        ([(3, one)] * 4, f32(-(2.0**23) - 1), f32(1.0), False),
        ([(3, one)] * 4, f32(8388607.5), f32(1.0), False),
        ([(3, one)] * 4, f32(-8388607.5), f32(1.0), False),
        # alpha next to the subnormal range and below it
        ([(0, one)] * 4, f32(-126.0), f32(1.0), False),
        ([(0, one)] * 4, f32(-127.0), f32(1.0), False),
        ([(0, one)] * 4, f32(-149.0), f32(1.0), False),
        ([(0, one)] * 4, f32(-150.0), f32(1.0), False),
        ([(0, one)] * 4, f32(-149.5), f32(1.0), False),
        # Old normalizers: subnormal, negative, zero of both signs, NaN, infinities
        ([(0, one)] * 4, f32(0.0), 0x00000005, False),
        ([(0, one)] * 4, f32(1.0), f32(-3.0), False),
        ([(0, one)] * 4, f32(0.0), f32(-4.0), False),
        ([ref.EMPTY] * 4, f32(1.0), 0x80000000, False),
        ([ref.EMPTY] * 4, ref.NEG_INF, 0x80000000, False),
        ([(0, one)] * 4, f32(0.0), ref.QNAN, False),
        ([(0, one)] * 4, f32(5.0), ref.POS_INF, False),
        ([(0, one)] * 4, f32(5.0), ref.NEG_INF, False),
        # Special old maxima and special chunks
        ([(0, one)] * 4, ref.QNAN, f32(1.0), False),
        ([(0, one)] * 4, ref.POS_INF, f32(1.0), False),
        ([(0, one)] * 4, 0x7F800001, f32(1.0), True),
        ([(0, one), ("nan", ref.QNAN), ref.EMPTY, (1, one)], f32(1.0), f32(1.0), True),
        ([(0, one), ("+inf", ref.QNAN), ref.EMPTY, (1, one)], f32(1.0), f32(1.0), False),
        # Normalizers that give a tiny, a huge or a subnormal d' for the reciprocal
        ([(0, 0x00000003), ref.EMPTY, ref.EMPTY, ref.EMPTY], 0, 0, True),
        ([(0, 0x00800000), ref.EMPTY, ref.EMPTY, ref.EMPTY], 0, 0, True),
        ([(0, 0x7E800000), ref.EMPTY, ref.EMPTY, ref.EMPTY], 0, 0, True),
        ([(0, 0x7E7FFFFF), ref.EMPTY, ref.EMPTY, ref.EMPTY], 0, 0, True),
        ([(0, 0xFE800000), ref.EMPTY, ref.EMPTY, ref.EMPTY], 0, 0, True),
        ([(0, 0x7F7FFFFF), (0, 0x7F7FFFFF), ref.EMPTY, ref.EMPTY], 0, 0, True),
        # Cancellation to zero
        ([(0, one), (0, f32(-1.0)), ref.EMPTY, ref.EMPTY], 0, 0, True),
    ]
    return rows


async def run_rows(dut, rows, stall, gap):
    bench = PipeBench(dut, ROWEND_LAT, dut.row_valid_e0, dut.stats_valid_e20, stall, gap)
    await bench.start()
    rng = bench.rng
    items = [(row, rng.getrandbits(8)) for row in rows]

    def drive(item):
        (parts, old_m, old_d, init), tag = item
        word = 0
        for p, pair in enumerate(parts):
            word |= encode_pair(pair) << (PAIR_W * p)
        dut.row_partials_e0.value = word
        dut.row_old_m_e0.value = old_m
        dut.row_old_d_e0.value = old_d
        dut.row_init_e0.value = int(init)
        dut.row_tag_e0.value = tag

    def scramble():
        dut.row_partials_e0.value = rng.getrandbits(4 * PAIR_W)
        dut.row_old_m_e0.value = rng.getrandbits(32)
        dut.row_old_d_e0.value = rng.getrandbits(32)
        dut.row_init_e0.value = rng.getrandbits(1)
        dut.row_tag_e0.value = rng.getrandbits(8)

    def sample():
        return decode_row(int(dut.stats_row_e20.value)), int(dut.stats_tag_e20.value)

    failures = []

    def check(item, output, index):
        (parts, old_m, old_d, init), tag = item
        got, got_tag = output
        want = ref.rowend(parts, old_m, old_d, init)
        wrong = [name for name in FIELDS if got[name] != want[name]]
        if wrong or got_tag != tag:
            shown = ", ".join(
                f"{name} {got[name]} not {want[name]}" if name == "m" else
                f"{name} {got[name]:#x} not {want[name]:#x}" for name in wrong
            )
            failures.append(
                f"row {index}: {' '.join(show_pair(p) for p in parts)} old ({old_m:#010x}, "
                f"{old_d:#010x}) init {int(init)}: {shown}, tag {got_tag:#x} not {tag:#x}"
            )

    done = await bench.run(items, drive, scramble, sample, check)
    for line in failures[:20]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} of {done} rows differ from the reference"
    dut._log.info("%d rows match the reference", done)


@cocotb.test()
async def rowend_directed(dut):
    """Masked rows, the old maximum's ceiling and limits, alpha edges, special old statistics."""
    rows = directed_rows()
    dut._log.info("running %d directed rows", len(rows))
    await run_rows(dut, rows, stall=0.3, gap=0.2)


@cocotb.test()
async def rowend_random(dut):
    """Random partials and old statistics of every class, with and without init."""
    rng = random.Random(random.getrandbits(32))
    rows = [random_row(rng) for _ in range(4000)]
    dut._log.info("running %d random rows", len(rows))
    await run_rows(dut, rows, stall=0.2, gap=0.1)
