"""The row path's reference arithmetic against NumPy float32, which rounds as IEEE 754 does."""

import random

import numpy as np

import smx_rows_ref as ref

COUNT = 20000


def as_float(bits):
    return np.array([bits], dtype=np.uint32).view(np.float32)[0]


def as_bits(x):
    return int(np.array([x], dtype=np.float32).view(np.uint32)[0])


def random_fp32(rng):
    kind = rng.randrange(4)
    if kind == 0:
        return rng.getrandbits(32)
    sign = rng.getrandbits(1) << 31
    if kind == 1:
        return sign | rng.getrandbits(23)
    if kind == 2:
        return sign | (rng.randint(100, 140) << 23) | rng.getrandbits(23)
    return sign | (rng.randint(250, 254) << 23) | rng.getrandbits(23)


def test_fadd_matches_numpy():
    rng = random.Random(11)
    checked = 0
    with np.errstate(all="ignore"):
        for _ in range(COUNT):
            a, b = random_fp32(rng), random_fp32(rng)
            if rng.random() < 0.3:
                # Near cancellation
                b = (a ^ 0x80000000) + rng.randint(-3, 3)
                b &= 0xFFFFFFFF
            want = as_bits(as_float(a) + as_float(b))
            if ref.is_nan(want):
                want = ref.QNAN
            assert ref.fadd(a, b) == want, f"{a:#010x} + {b:#010x}"
            checked += 1
    print(f"{checked} additions match float32")


def test_recip_matches_numpy():
    rng = random.Random(12)
    with np.errstate(all="ignore"):
        for _ in range(COUNT):
            d = (rng.getrandbits(1) << 31) | (rng.randint(1, 252) << 23) | rng.getrandbits(23)
            want = as_bits(np.float32(1.0) / as_float(d))
            assert ref.recip(d) == want, f"1 / {d:#010x}"
    print(f"{COUNT} reciprocals match float32")


def test_scale_matches_numpy():
    rng = random.Random(13)
    for _ in range(COUNT):
        d = random_fp32(rng)
        if ref.is_nan(d) or ref.is_inf(d):
            continue
        shift = rng.randint(1, 300)
        want = as_bits(np.ldexp(np.float64(as_float(d)), -shift).astype(np.float32))
        if abs(float(as_float(d))) * 2.0**-shift < 2.0**-126:
            want = d & 0x80000000
        assert ref.scale_down(d, shift) == want, f"{d:#010x} >> {shift}"
    print(f"{COUNT} scaled terms match float64 scaling with the flush")


def test_statistics_rules():
    # The identity, alpha and the old maximum ceiling on hand-worked values
    one = as_bits(1.0)
    assert ref.merge(ref.EMPTY, (3, one)) == (3, one)
    assert ref.merge(ref.EMPTY, ref.EMPTY) == ref.EMPTY
    assert ref.merge((0, one), (2, one)) == (2, as_bits(1.25))
    assert ref.alpha("-inf", "-inf") == one
    assert ref.alpha("-inf", 4) == 0
    assert ref.alpha(3, 4) == as_bits(0.5)
    assert ref.alpha(-145, 4) == 1
    assert ref.alpha(-146, 4) == 0
    assert ref.old_max(as_bits(2.5)) == 3
    assert ref.old_max(as_bits(-2.5)) == -2
    assert ref.old_max(as_bits(-0.5)) == 0
    assert ref.old_max(as_bits(1e-40)) == 1
    assert ref.old_max(as_bits(8388609.0)) == ref.M_LIMIT
    assert ref.old_max(as_bits(-3e38)) == -ref.M_LIMIT
    assert ref.recip(as_bits(2.0**126)) == 0
    assert ref.recip(as_bits(-(2.0**126))) == 0x80000000
    assert ref.recip(as_bits(2.0**-126)) == as_bits(2.0**126)
    assert ref.max_fp32(-ref.M_LIMIT) == as_bits(-(2.0**23))
