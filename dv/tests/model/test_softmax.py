"""SOFTMAX and the VEC row scale of the model"""

import math
import re
from pathlib import Path

import numpy as np
import pytest

import softmax_reference as ref
import softmax_targets as targets
from checks import softmax as check
from model import encode as enc
from model import errors as er
from model import formats as fm
from model import quant
from model import softmax as smx
from model import vec
from model.npu import Npu

DOC = Path(__file__).resolve().parents[3] / "doc" / "softmax.rst"
TABLE = [tuple(int(value) for value in row) for row in smx.POW2_TABLE.tolist()]
QNAN = 0x7FC00000


def bits(values):
    return [int(word) for word in fm.fp32_to_bits(np.asarray(values, dtype=np.float32)).ravel()]


def doc_table():
    text = DOC.read_text().split("Power-of-two table", 1)[1]
    return [tuple(int(value) for value in match) for match in re.findall(r"^(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s*$", text, re.M)]


# Power of two


def test_table_is_the_specification_table():
    rows = doc_table()
    assert [row[0] for row in rows] == list(range(64))
    assert [row[1:] for row in rows] == TABLE


def test_power_of_two_over_every_fraction():
    u = np.arange(1 << 24, dtype=np.int64)
    significand, n = smx.pow2(u - (1 << 24))
    assert (n == -1).all()
    assert significand.min() >= 1 << 23 and significand.max() <= (1 << 24) - 1
    exact = np.exp2(u / 2.0**24)
    error = np.abs(significand * 2.0**-23 - exact) / exact
    print(f"largest relative error of P * 2^-23 over every fraction: {error.max():.4g} (2^{math.log2(error.max()):.2f})")
    assert error.max() <= 1.33e-7 and math.log2(error.max()) <= -22.85 + 0.005
    assert smx.pow2(np.array([0]))[0][0] == 1 << 23


def test_power_of_two_scales_by_n():
    t = np.array([0, -1, -(1 << 24), -(5 << 24) - 12345, -(1 << 30) - 7])
    significand, n = smx.pow2(t)
    for value, p, m in zip(t.tolist(), significand.tolist(), n.tolist()):
        assert (p, m) == ref.power(value, TABLE)


# Bit-exact agreement with the scalar rendering


def model_row(values, scale, init=True, norm=False, m_old=0.0, d_old=0.0, causal=False, q0=0, k0=0):
    old = {} if init else dict(m_old=np.array([m_old], np.float32), d_old=np.array([d_old], np.float32))
    result = smx.compute(np.asarray(values, np.float32)[None, :], enc.fp32_bits(scale), init, norm, causal, q0, k0, **old)
    return bits(result.values), bits(result.m)[0], bits(result.d)[0], bits(result.alpha)[0], bits(result.recip)[0]


def reference_row(values, scale, init=True, norm=False, m_old=0.0, d_old=0.0, masked=None):
    return ref.row(bits(values), enc.fp32_bits(scale), TABLE, init, norm, masked, bits([m_old])[0], bits([d_old])[0])


SPECIAL_SCORES = [0.0, -0.0, 1e-45, -1e-45, 1e-38, 3.4e38, -3.4e38, np.inf, -np.inf, np.nan]


@pytest.mark.parametrize("seed", range(12))
def test_random_rows_match_the_scalar_rendering(seed):
    rng = np.random.default_rng(seed)
    length = int(rng.choice([1, 3, 16, 17, 40, 64, 65, 130]))
    spread = float(rng.choice([1.0, 30.0, 1e4, 1e30]))
    values = (rng.standard_normal(length) * spread).astype(np.float32)
    if seed % 3 == 0:
        values[rng.integers(0, length)] = -np.inf
    scale = float(rng.choice([1.0, 1 / math.sqrt(128), -0.5, 3e-39, 1e20, 0.0]))
    init = bool(seed % 2)
    m_old = float(rng.choice([-np.inf, 0.0, -0.0, 2.5, -7.25, 1e9, -1e30, 30.0]))
    d_old = float(rng.choice([0.0, 1.0, 0.75, 3e-39, 12345.0, 1e38]))
    for norm in (False, True):
        got = model_row(values, scale, init, norm, m_old, d_old)
        want = reference_row(values, scale, init, norm, m_old, d_old)
        assert got == want, (seed, norm)


@pytest.mark.parametrize("special", SPECIAL_SCORES)
@pytest.mark.parametrize("norm", [False, True])
def test_special_scores_match_the_scalar_rendering(special, norm):
    values = np.array([1.5, -2.0, 0.25] * 7, dtype=np.float32)
    values[9] = special
    for scale in (1.0, 1e-30, 1e30):
        assert model_row(values, scale, norm=norm) == reference_row(values, scale, norm=norm)


OLD_STATISTICS = [
    (-np.inf, 0.0),
    (-np.inf, 5.0),
    (-np.inf, np.nan),
    (3.0, 1.0),
    (2.5, 1.0),
    (-0.5, 1.0),
    (40.0, 1.0),
    (-200.0, 1.0),
    (1e30, 1.0),
    (-1e30, 1.0),
    (np.inf, 1.0),
    (np.nan, 1.0),
    (3.0, np.nan),
    (3.0, np.inf),
    (3.0, -2.0),
    (3.0, 1e-40),
    (3.0, 3e38),
    (3.0, -0.0),
]


@pytest.mark.parametrize("m_old, d_old", OLD_STATISTICS)
def test_old_statistics_match_the_scalar_rendering(m_old, d_old):
    values = np.array([0.5, 2.0, -1.0, 3.0, 1.0] * 5, dtype=np.float32)
    for norm in (False, True):
        assert model_row(values, 1.0, False, norm, m_old, d_old) == reference_row(values, 1.0, False, norm, m_old, d_old)


def test_causal_mask_matches_the_scalar_rendering():
    rng = np.random.default_rng(11)
    values = rng.standard_normal((6, 40)).astype(np.float32)
    values[2, 30] = np.nan
    q0, k0 = 20, 17
    result = smx.compute(values, enc.fp32_bits(0.7), True, True, True, q0, k0)
    for r in range(6):
        masked = [k0 + c > q0 + r for c in range(40)]
        want = ref.row(bits(values[r]), enc.fp32_bits(0.7), TABLE, True, True, masked)
        assert bits(result.values[r]) == want[0]
        assert [bits(result.m)[r], bits(result.d)[r], bits(result.alpha)[r], bits(result.recip)[r]] == list(want[1:])
    # the NaN at column 30 of row 2 is masked (17 + 30 > 22)
    assert not result.invalid.any()


# Accuracy against float64


# The absolute limits below 2^-126 are checked in softmax_subnormal.py
@pytest.mark.parametrize("scale", targets.SCALES)
@pytest.mark.parametrize("pattern", targets.PATTERNS)
def test_rows_within_the_relative_limits(pattern, scale):
    worst = 0.0
    for length in targets.LENGTHS:
        case = targets.measure_case(pattern, length, scale)
        assert case.output.relative_failures == 0, case
        assert case.power.relative_failures == 0, case
        assert case.rounded.relative_failures == 0, case
        assert case.max_mismatches == 0, case
        worst = max(worst, case.output.relative)
    print(f"{pattern} at scale {scale:.4g}: worst output error {worst:.3g} against the limit {check.OUTPUT_LIMIT:.3g}")


def test_limit_checks_can_fail():
    values = targets.scores("underflow", 64, 2, np.random.default_rng(1))
    result = smx.compute(values, enc.fp32_bits(1.0), norm=True)
    spoiled = check.check_output(result.values * np.float32(1 + 2.0**-15), values, 1.0)
    assert spoiled.relative_failures > 0
    # Move the results below 2^-126 by 2^-141, twice their absolute limit
    tiny = np.abs(result.values) < np.float32(2.0**-126)
    assert tiny.any()
    moved = np.where(tiny, result.values + np.float32(2.0**-141), result.values).astype(np.float32)
    shifted = check.check_output(moved, values, 1.0)
    assert shifted.absolute_failures > 0


@pytest.mark.parametrize("causal", [False, True])
def test_tiled_attention_within_the_bound(causal):
    outcome = targets.attention(causal=causal, q0=128 if causal else 0)
    print(f"attention causal={causal}: worst error/bound {outcome.worst_ratio:.3f} over {outcome.outputs} outputs")
    assert outcome.failures == 0 and outcome.worst_ratio <= 1.0


# Special rows


def test_one_score_rows():
    values = np.array([[7.5], [-np.inf], [np.nan], [np.inf], [-2.0 * math.log(2)]], np.float32)
    result = smx.compute(values, enc.fp32_bits(1.0), norm=True)
    # A lone score gives 1 only within the limits, because d is truncated and recip rounded
    assert abs(result.values[0, 0] - 1.0) <= 2.0**-16 and result.values[4, 0] == 1.0
    assert bits(result.values[1:4, 0]) == [0, QNAN, QNAN]
    assert bits(result.m) == bits([11.0, -np.inf])[:2] + [QNAN, 0x7F800000] + bits([-2.0])
    assert bits(result.d)[1:] == [0, QNAN, QNAN, 0x3F800000]
    assert bits(result.alpha) == [0, 0x3F800000, QNAN, QNAN, 0]
    assert bits(result.recip)[1:] == [0, QNAN, QNAN, 0x3F800000]
    assert list(result.invalid) == [False, False, True, True, False]
    for row in range(5):
        want = reference_row(values[row], 1.0, norm=True)
        assert bits(result.values[row]) == want[0]


def test_fully_masked_row_keeps_empty_statistics():
    values = np.ones((2, 20), np.float32)
    result = smx.compute(values, enc.fp32_bits(1.0), True, True, True, q0=0, k0=5)
    assert not result.values.view(np.uint32).any()
    assert np.isneginf(result.m).all() and not result.d.view(np.uint32).any()
    assert (result.alpha == 1.0).all() and not result.recip.view(np.uint32).any()
    # A later tile with the same row still empty keeps alpha 1
    again = smx.compute(values, enc.fp32_bits(1.0), False, False, True, q0=0, k0=25, m_old=result.m, d_old=result.d)
    assert np.isneginf(again.m).all() and (again.alpha == 1.0).all() and not again.recip.view(np.uint32).any()


def test_alpha_is_one_when_the_maximum_stays():
    first = smx.compute(np.array([[5.0, 1.0]], np.float32), enc.fp32_bits(1.0))
    second = smx.compute(np.array([[2.0, 4.0]], np.float32), enc.fp32_bits(1.0), False, m_old=first.m, d_old=first.d)
    assert second.m[0] == first.m[0] and second.alpha[0] == 1.0


def test_alpha_underflows_below_the_smallest_subnormal():
    for step, want in ((126, 2.0**-126), (149, 2.0**-149), (150, 0.0)):
        result = smx.compute(np.array([[float(step) * math.log(2)]], np.float32), enc.fp32_bits(1.0), False, m_old=np.array([0.0], np.float32), d_old=np.array([1.0], np.float32))
        shift = result.m[0]
        assert result.alpha[0] == np.float32(2.0 ** -float(shift) if shift <= 149 else 0.0)
    assert want == 0.0


def test_recip_special_ranges():
    d = np.array([0.0, -0.0, 1e-40, 2.0**-126, 2.0**126, -2.0**126, np.inf, -np.inf, np.nan, 3.0, -3.0], np.float32)
    got = bits(smx.recip_of(d))
    assert got[:3] == [0, 0, 0]
    assert got[3] == bits([2.0**126])[0]
    assert got[4:8] == [0, 0x80000000, 0, 0x80000000]
    assert got[8] == QNAN
    assert got[9:] == bits([np.float32(1) / np.float32(3), -(np.float32(1) / np.float32(3))])


# Merge


PAIRS = [
    (-np.inf, 0.0),
    (-np.inf, 2.0),
    (0.0, 1.0),
    (3.0, 0.75),
    (-5.0, 12.0),
    (200.0, 1.0),
    (3.0, 1e-40),
    (3.0, -4.0),
    (3.0, np.inf),
    (np.inf, np.nan),
    (np.nan, np.nan),
]


@pytest.mark.parametrize("m, d", PAIRS)
def test_empty_pair_is_the_identity(m, d):
    got_m, got_d = smx.merge(-np.inf, np.float32(0.0), m, np.float32(d))
    assert (np.isnan(got_m) and np.isnan(m)) or got_m == m
    assert bits([got_d]) == bits([np.float32(d)]) or (np.isnan(d) and bits([got_d]) == [QNAN])


def test_empty_pair_turns_a_negative_zero_d_positive():
    # The merge adds +0 to the other term, so (M, -0) comes out as (M, +0)
    _, got_d = smx.merge(-np.inf, np.float32(0.0), 3.0, np.float32(-0.0))
    assert bits([got_d]) == [0]


def test_merge_is_commutative_and_matches_the_scalar_rendering():
    rng = np.random.default_rng(2)
    for _ in range(400):
        a, b = PAIRS[rng.integers(len(PAIRS))], PAIRS[rng.integers(len(PAIRS))]
        first = smx.merge(a[0], np.float32(a[1]), b[0], np.float32(b[1]))
        second = smx.merge(b[0], np.float32(b[1]), a[0], np.float32(a[1]))
        assert bits([first[1]]) == bits([second[1]])
        assert (np.isnan(first[0]) and np.isnan(second[0])) or first[0] == second[0]

        def scalar(pair):
            m = pair[0]
            m = ref.NEG_INF if m == -np.inf else ref.POS_INF if m == np.inf else ref.NAN if np.isnan(m) else int(m)
            return m, bits([pair[1]])[0]

        want = ref.merge(scalar(a), scalar(b))
        assert bits([first[1]])[0] == want[1]


def test_merge_flushes_small_scaled_terms():
    _, d = smx.merge(0.0, np.float32(1.0), -127.0, np.float32(1.5))
    assert d == 1.0
    _, d = smx.merge(0.0, np.float32(1.0), -125.0, np.float32(1.0))
    assert d == np.float32(1.0) + np.float32(2.0**-125)


def test_chained_tiles_give_the_whole_row_statistics():
    rng = np.random.default_rng(6)
    values = (rng.standard_normal((8, 512)) * 6).astype(np.float32)
    whole = smx.compute(values, enc.fp32_bits(0.3))
    m = d = None
    for j in range(4):
        part = smx.compute(values[:, 128 * j : 128 * (j + 1)], enc.fp32_bits(0.3), j == 0, m_old=m, d_old=d)
        m, d = part.m, part.d
    assert np.array_equal(m, whole.m)
    fixed = targets.exact_fixed_scores(values, 0.3)
    exact = np.array([sum(2.0 ** ((y - (int(top) << 24)) / 2.0**24) for y in row) for row, top in zip(fixed, m)])
    assert np.all(np.abs(d - exact) / exact < (512 // 64 + 4) * 2.0**-24 + 2.0**-22)
    assert np.all(np.abs(whole.d - exact) / exact < (512 // 64 + 4) * 2.0**-24 + 2.0**-22)


# Descriptors


def softmax_job(training=False, scores=None, extra=(), seed=0, **fields):
    base = dict(rows=4, cols=40, src_addr=0x0, dst_addr=0x4000, stats_addr=0x8000, src_pitch=256, dst_pitch=256, scale=1.0, init=1, norm=1, flag_mode=1)
    base.update(fields)
    npu = Npu(training=training)
    if scores is None:
        scores = np.random.default_rng(3).standard_normal((16, 64)).astype(np.float32) * 4
    npu.spm.write(0, scores.tobytes())
    ring = enc.Ring(0x10_0000, 16)
    ring.add_job(1, [enc.softmax_descriptor(**base)] + list(extra), record_addr=0x20_0000, seed=seed)
    npu.load_ring(ring)
    (result,) = npu.run()
    return npu, result


def test_softmax_words():
    desc = enc.Softmax(fmt=2, round=1, flag_mode=2, init=1, norm=1, causal=1, rows=3, cols=70, src_addr=0x100, dst_addr=0x200,
                       scale_addr=0x300, src_pitch=0x400, dst_pitch=0x500, scale_pitch=0x600, stats_addr=0x700,
                       scale=0x3DB504F3, q0=0x1234, k0=0x5678, signal_en=1, signal_sem=5)
    data = desc.pack()
    words = [int.from_bytes(data[4 * i : 4 * i + 4], "little") for i in range(16)]
    assert words[0] == 0x32 | 1 << 8 | 5 << 9
    assert words[1] == 2 | 1 << 5 | 2 << 8 | 1 << 12 | 1 << 13 | 1 << 14
    assert words[2] == 3 | 70 << 16
    assert words[3:10] == [0x100, 0x200, 0x300, 0x400, 0x500, 0x600, 0x700]
    assert words[10] == 0x3DB504F3 and words[11] == 0x1234 | 0x5678 << 16
    assert not any(words[12:])
    assert enc.decode(data) == desc


def test_vec_rowscale_words():
    data = enc.Vec(ops=vec.OP_RELU, rowscale=2, flag_mode=1, rows=4, cols=8, stats_addr=0x9_8760).pack()
    words = [int.from_bytes(data[4 * i : 4 * i + 4], "little") for i in range(16)]
    assert words[1] == vec.OP_RELU | 2 << 5 | 1 << 9
    assert words[11] == 0x9_8760


def test_softmax_runs_through_the_queue():
    npu, result = softmax_job()
    assert result.status == er.STATUS_OK
    scores = np.random.default_rng(3).standard_normal((16, 64)).astype(np.float32) * 4
    values = scores.reshape(-1)[: 4 * 64].reshape(4, 64)[:, :40]
    want = smx.compute(values, enc.fp32_bits(1.0), norm=True)
    got = np.frombuffer(npu.spm.read(0x4000, 4 * 256), np.float32).reshape(4, 64)[:, :40]
    assert np.array_equal(got.view(np.uint32), want.values.view(np.uint32))
    assert check.check_output(got, values, 1.0).relative_failures == 0


def test_statistics_layout():
    npu, result = softmax_job(rows=5, dst_pitch=256)
    assert result.status == er.STATUS_OK
    assert smx.vector_bytes(5) == 32 and smx.vector_bytes(8) == 32 and smx.vector_bytes(9) == 64
    scores = np.random.default_rng(3).standard_normal((16, 64)).astype(np.float32) * 4
    want = smx.compute(scores[:5 * 4].reshape(-1)[: 5 * 64].reshape(5, 64)[:, :40], enc.fp32_bits(1.0), norm=True)
    for stat, vector in enumerate((want.m, want.d, want.alpha, want.recip)):
        start = 0x8000 + 32 * stat
        assert npu.spm.read(start, 20) == vector.tobytes()
        # the last 12 bytes of each vector are not written
        assert not npu.spm.defined[start + 20 : start + 32].any()


def test_causal_descriptor():
    npu, _ = softmax_job(causal=1, q0=3, k0=2, rows=4, cols=8, norm=0)
    got = np.frombuffer(npu.spm.read(0x4000, 4 * 256), np.float32).reshape(4, 64)[:, :8]
    for r in range(4):
        assert (got[r, 2 + r :] == 0).all() and (got[r, : 2 + r] > 0).all()


@pytest.mark.parametrize("fmt", [0, 1, 2, 3, 4, 5])
def test_mx_output_is_the_quant_of_the_fp32_output(fmt):
    nb = 2
    block_bytes = quant.block_bytes(fmt)
    fp32, _ = softmax_job(fmt=7, norm=0)
    mx, result = softmax_job(fmt=fmt, norm=0, dst_pitch=64, scale_addr=0xC000, scale_pitch=nb)
    assert result.status == er.STATUS_OK
    values = np.frombuffer(fp32.spm.read(0x4000, 4 * 256), np.float32).reshape(4, 64)[:, :40]
    codes, scales, _ = quant.quantize_matrix(fmt, values)
    for r in range(4):
        assert mx.spm.read(0x4000 + 64 * r, nb * block_bytes) == fm.pack_elements(fmt, codes[r])[: nb * block_bytes]
        assert mx.spm.read(0xC000 + nb * r, nb) == scales[r].astype(np.uint8).tobytes()
    # the partial block's padding is written as zeros
    row = fm.unpack_elements(fmt, mx.spm.read(0x4000, nb * block_bytes), 64)
    assert not row[40:].any()


def test_stochastic_mx_output_follows_quant_seeding():
    seed = 0x5EED
    mx, result = softmax_job(training=True, fmt=2, round=1, norm=1, dst_pitch=64, scale_addr=0xC000, scale_pitch=2, seed=seed)
    assert result.status == er.STATUS_OK
    fp32, _ = softmax_job(fmt=7, norm=1)
    values = np.frombuffer(fp32.spm.read(0x4000, 4 * 256), np.float32).reshape(4, 64)[:, :40]
    # SOFTMAX is at position 1 of its job, and its lanes step as QUANT's axis-0 lanes
    words = quant.random_words(enc.Quant(axis=0, rows=4, cols=40), seed, 1, 4, 64)
    codes, scales, _ = quant.quantize_matrix(2, values, 0, True, words)
    for r in range(4):
        assert mx.spm.read(0x4000 + 64 * r, 64) == fm.pack_elements(2, codes[r])
    rne, _ = softmax_job(fmt=2, norm=1, dst_pitch=64, scale_addr=0xC000, scale_pitch=2)
    assert rne.spm.read(0x4000, 256) != mx.spm.read(0x4000, 256)


def test_flags_invalid_and_trap():
    scores = np.zeros((16, 64), np.float32)
    scores[1, 3] = np.nan
    _, sticky = softmax_job(scores=scores)
    assert sticky.status == er.STATUS_OK and sticky.flags == vec.FLAG_INVALID
    npu, trapped = softmax_job(scores=scores, flag_mode=2)
    assert (trapped.error, trapped.index) == (er.ERR_FP_TRAP, 1)
    # the trapping descriptor still wrote its results
    assert npu.spm.read(0x4000 + 256, 4) == QNAN.to_bytes(4, "little")
    _, ignored = softmax_job(scores=scores, flag_mode=0)
    assert ignored.status == er.STATUS_OK and ignored.flags == 0


def test_saturation_flag_and_no_underflow():
    # Row 0 peaks at 0.95, which E4M3 clamps to 448 x 2^-9
    scores = np.full((16, 64), -3.0, np.float32)
    scores[0, 0] = 0.926 * math.log(2)
    # Row 4's second block holds only powers near 2^-149, whose scale QUANT clamps at -127
    scores[4, :] = -103.5
    scores[4, 0] = 0.0
    _, result = softmax_job(scores=scores, fmt=2, norm=0, dst_pitch=64, scale_addr=0xC000, scale_pitch=2, flag_mode=2)
    assert result.status == er.STATUS_OK and result.flags == vec.FLAG_SATURATE
    values = smx.compute(scores[4:5, :40], enc.fp32_bits(1.0)).values
    assert values[0, 32:].max() == np.float32(2.0**-149)
    _, _, quant_flags = quant.quantize_matrix(2, values)
    assert quant_flags == vec.FLAG_UNDERFLOW


def test_in_place_fp32_result_is_defined():
    npu, result = softmax_job(dst_addr=0x0, dst_pitch=256)
    assert result.status == er.STATUS_OK and npu.spm.defined[0 : 4 * 40].all()
    npu, _ = softmax_job(dst_addr=0x20, dst_pitch=256)
    assert not npu.spm.defined[0x20 : 0x20 + 160].any()
    npu, _ = softmax_job(fmt=2, dst_addr=0x0, dst_pitch=64, scale_addr=0xC000, scale_pitch=2)
    assert not npu.spm.defined[0:64].any()


def test_old_statistics_are_read():
    first, _ = softmax_job(cols=24, norm=0)
    scores = np.random.default_rng(3).standard_normal((16, 64)).astype(np.float32) * 4
    values = scores.reshape(-1)[: 4 * 64].reshape(4, 64)
    npu = first
    ring = enc.Ring(0x10_0000, 16)
    ring.add_job(2, [enc.softmax_descriptor(4, 16, 4 * 24, 0x4000 + 4 * 24, 0x8000, src_pitch=256, dst_pitch=256, init=0, flag_mode=1)], record_addr=0x20_0000)
    npu.load_ring(ring)
    (result,) = npu.run()
    assert result.status == er.STATUS_OK
    whole = smx.compute(values[:, :40], enc.fp32_bits(1.0))
    got_m = np.frombuffer(npu.spm.read(0x8000, 16), np.float32)
    assert np.array_equal(got_m, whole.m)


@pytest.mark.parametrize(
    "fields, error",
    [
        (dict(reserved_fmt=1), er.ERR_RESERVED),
        (dict(reserved_mode=1), er.ERR_RESERVED),
        (dict(reserved_flags=1), er.ERR_RESERVED),
        (dict(reserved_stats=1), er.ERR_RESERVED),
        (dict(reserved_scale=1), er.ERR_RESERVED),
        (dict(reserved=1), er.ERR_RESERVED),
        (dict(irq=1), er.ERR_RESERVED),
        (dict(round=1), er.ERR_TRAINING),
        (dict(round=1, fmt=7, reserved_fmt=1), er.ERR_RESERVED),
        (dict(fmt=6), er.ERR_FORMAT),
        (dict(fmt=8), er.ERR_FORMAT),
        (dict(fmt=15, round=1), er.ERR_TRAINING),
        (dict(rows=0), er.ERR_FIELD),
        (dict(cols=0), er.ERR_FIELD),
        (dict(flag_mode=3), er.ERR_FIELD),
        (dict(scale=math.inf), er.ERR_FIELD),
        (dict(scale=-math.inf), er.ERR_FIELD),
        (dict(scale=math.nan), er.ERR_FIELD),
        (dict(dst_pitch=128), er.ERR_FIELD),
        (dict(fmt=2, dst_pitch=32, scale_addr=0xC000, scale_pitch=2), er.ERR_FIELD),
        (dict(fmt=2, dst_pitch=64, scale_addr=0xC000, scale_pitch=1), er.ERR_FIELD),
        (dict(fmt=5, dst_pitch=32, scale_addr=0xFFFFF, scale_pitch=2), er.ERR_FIELD),
        (dict(src_addr=0xFFF00), er.ERR_FIELD),
        (dict(dst_addr=0xFFF00), er.ERR_FIELD),
        (dict(stats_addr=0xFFFA0), er.ERR_FIELD),
        (dict(stats_addr=0xFFF84), er.ERR_ALIGN),
        (dict(stats_addr=0x0), er.ERR_FIELD),
        (dict(stats_addr=0x4200), er.ERR_FIELD),
        (dict(fmt=2, dst_pitch=64, scale_addr=0x8010, scale_pitch=2), er.ERR_FIELD),
        (dict(dst_pitch=128, src_addr=4), er.ERR_FIELD),
        (dict(src_addr=4), er.ERR_ALIGN),
        (dict(src_pitch=260), er.ERR_ALIGN),
        (dict(dst_addr=0x4010), er.ERR_ALIGN),
        (dict(dst_pitch=272), er.ERR_ALIGN),
        (dict(stats_addr=0x8004), er.ERR_ALIGN),
        (dict(fmt=2, dst_pitch=48, scale_addr=0xC000, scale_pitch=2), er.ERR_FIELD),
        (dict(fmt=3, dst_pitch=48, scale_addr=0xC000, scale_pitch=2), er.ERR_ALIGN),
    ],
)
def test_softmax_legality(fields, error):
    _, result = softmax_job(**fields)
    assert (result.error, result.index) == (error, 1)


@pytest.mark.parametrize(
    "fields",
    [
        dict(round=1, fmt=2, dst_pitch=64, scale_addr=0xC000, scale_pitch=2),
        dict(scale_addr=0xFFFFF, scale_pitch=0),
        dict(q0=0xFFFF, k0=0xFFFF),
        dict(rows=1, dst_pitch=0, src_pitch=0),
        dict(stats_addr=0xFFF00, rows=4),
        dict(scale=-2.5),
        dict(scale=1e-40),
    ],
)
def test_legal_softmax_corners(fields):
    _, result = softmax_job(training=True, **fields)
    assert result.status == er.STATUS_OK, er.ERROR_NAMES.get(result.error)


def test_softmax_is_legal_in_both_builds():
    for training in (False, True):
        _, result = softmax_job(training=training)
        assert result.status == er.STATUS_OK


def test_footprint_covers_statistics_also_with_init():
    desc = enc.softmax_descriptor(4, 40, 0x0, 0x4000, 0x8000, src_pitch=256, dst_pitch=256, init=1)
    footprint = smx.footprint(desc, None)
    assert (0x8000, 0x8010) in footprint.spm_write and (0x8000 + 96, 0x8000 + 112) in footprint.spm_write
    chained = enc.softmax_descriptor(4, 40, 0x0, 0x4000, 0x8000, src_pitch=256, dst_pitch=256, init=0)
    assert (0x8000, 0x8010) in smx.footprint(chained, None).spm_read


# VEC row scale


def rowscale_job(rowscale, ops=0, stats=None, source=None, **fields):
    npu = Npu()
    rows, cols = 5, 24
    source = np.random.default_rng(8).standard_normal((rows, cols)).astype(np.float32) if source is None else source
    npu.spm.write(0x0, source.tobytes())
    if stats is not None:
        for stat, vector in enumerate(stats):
            npu.spm.write(0x8000 + 32 * stat, np.asarray(vector, np.float32).tobytes())
    npu.spm.write(0x6000, np.full(cols, 0.5, np.float32).tobytes())
    base = dict(ops=ops, src_pitch=4 * cols, dst_pitch=4 * cols, scale_addr=0x6000, flag_mode=1)
    base.update(fields)
    desc = enc.rowscale_descriptor(rowscale, rows, cols, 0x0, 0x4000, 0x8000, **base)
    ring = enc.Ring(0x10_0000, 16)
    ring.add_job(1, [desc], record_addr=0x20_0000)
    npu.load_ring(ring)
    (result,) = npu.run()
    out = np.frombuffer(npu.spm.read(0x4000, rows * cols * 4), np.float32).reshape(rows, cols)
    return npu, result, out, source


STATS = [
    np.zeros(5),
    np.ones(5),
    np.array([1.0, 0.5, 2.0**-149, np.nan, 0.0]),
    np.array([3.0, 1e-38, 3e38, -2.0, np.inf]),
]


@pytest.mark.parametrize("rowscale", [1, 2])
def test_rowscale_multiplies_each_row_first(rowscale):
    _, result, out, source = rowscale_job(rowscale, ops=vec.OP_SCALE, stats=STATS)
    factors = STATS[rowscale + 1].astype(np.float32)
    with np.errstate(all="ignore"):
        want = (source * factors[:, None]) * np.float32(0.5)
    want = np.where(np.isnan(want), np.float32(np.nan), want).astype(np.float32)
    assert np.array_equal(out.view(np.uint32), vec._canonical(want).view(np.uint32))
    flags = {1: vec.FLAG_INVALID | vec.FLAG_UNDERFLOW, 2: vec.FLAG_UNDERFLOW | vec.FLAG_OVERFLOW}
    assert result.status == er.STATUS_OK and result.flags == flags[rowscale]


def test_rowscale_of_a_fully_masked_row_gives_zero():
    source = np.random.default_rng(1).standard_normal((5, 24)).astype(np.float32)
    _, result, out, _ = rowscale_job(2, stats=[np.full(5, -np.inf), np.zeros(5), np.ones(5), np.zeros(5)], source=source)
    assert result.flags == 0 and not np.abs(out).any()


@pytest.mark.parametrize(
    "fields, error",
    [
        (dict(rowscale=3), er.ERR_FIELD),
        (dict(stats_addr=0x8004), er.ERR_ALIGN),
        (dict(stats_addr=0xFFFE0), er.ERR_FIELD),
        (dict(reserved_stats=1), er.ERR_RESERVED),
        (dict(reserved_ops=1), er.ERR_RESERVED),
    ],
)
def test_rowscale_legality(fields, error):
    rowscale = fields.pop("rowscale", 1)
    stats_addr = fields.pop("stats_addr", 0x8000)
    npu = Npu()
    ring = enc.Ring(0x10_0000, 16)
    ring.add_job(1, [enc.rowscale_descriptor(rowscale, 5, 24, 0x0, 0x4000, stats_addr, **fields)], record_addr=0x20_0000)
    npu.load_ring(ring)
    (result,) = npu.run()
    assert (result.error, result.index) == (error, 1)


def test_stats_fields_unchecked_without_rowscale():
    npu = Npu()
    ring = enc.Ring(0x10_0000, 16)
    ring.add_job(1, [enc.rowscale_descriptor(0, 5, 24, 0x0, 0x4000, 0x8004, ops=vec.OP_RELU, reserved_stats=3)], record_addr=0x20_0000)
    npu.load_ring(ring)
    (result,) = npu.run()
    assert result.status == er.STATUS_OK


def test_rowscale_read_footprint():
    desc = enc.rowscale_descriptor(1, 5, 24, 0x0, 0x4000, 0x8000)
    assert (0x8040, 0x8054) in vec.footprint(desc, None).spm_read
    desc = enc.rowscale_descriptor(2, 9, 24, 0x0, 0x4000, 0x8000)
    assert (0x8000 + 3 * 64, 0x8000 + 3 * 64 + 36) in vec.footprint(desc, None).spm_read


def test_rowscale_on_undefined_factors_is_undefined():
    npu, _, _, _ = rowscale_job(1)
    assert not npu.spm.defined[0x4000 : 0x4000 + 5 * 96].any()


def test_fully_masked_rows_end_with_zero_output():
    npu = Npu()
    npu.spm.write(0x0, np.random.default_rng(2).standard_normal((4, 64)).astype(np.float32).tobytes())
    npu.spm.write(0x6000, np.zeros((4, 16), np.float32).tobytes())
    body = [
        enc.softmax_descriptor(4, 64, 0x0, 0x4000, 0x8000, fmt=2, dst_pitch=64, scale_addr=0xC000, scale_pitch=2, src_pitch=256, causal=1, q0=10, k0=14, init=1),
        enc.rowscale_descriptor(enc.ROWSCALE_RECIP, 4, 16, 0x6000, 0x6000, 0x8000, flag_mode=1),
    ]
    ring = enc.Ring(0x10_0000, 16)
    ring.add_job(1, body, record_addr=0x20_0000)
    npu.load_ring(ring)
    (result,) = npu.run()
    assert result.status == er.STATUS_OK and result.flags == 0
    assert not any(npu.spm.read(0x4000, 4 * 64)) and not any(npu.spm.read(0xC000, 8))
    stats = np.frombuffer(npu.spm.read(0x8000, 4 * 32), np.float32).reshape(4, 8)[:, :4]
    assert np.isneginf(stats[0]).all() and bits(stats[1]) == [0] * 4 and (stats[2] == 1.0).all() and bits(stats[3]) == [0] * 4
    assert bits(np.frombuffer(npu.spm.read(0x6000, 4 * 64), np.float32)) == [0] * 64
