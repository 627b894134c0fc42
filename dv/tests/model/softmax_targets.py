"""Measurements of SOFTMAX and of tiled attention against float64"""

import math
from dataclasses import dataclass

import numpy as np

import softmax_reference as ref
from checks import accuracy
from checks import softmax as check
from model import encode as enc
from model import formats as fm
from model import quant
from model import softmax as smx
from model.npu import Npu

LENGTHS = (1, 2, 15, 16, 17, 31, 33, 63, 64, 65, 100, 255, 256, 257, 1000, 1024, 2047, 4095, 4096)
PATTERNS = ("ascending", "descending", "random", "wide", "underflow", "equal")
SCALES = (1.0, 1.0 / math.sqrt(128.0))
ROWS_PER_CASE = 3


def scores(pattern, length, rows, rng):
    """FP32 scores of one case; the wide and underflow patterns keep |x| within 1e4."""
    if pattern == "ascending":
        values = np.tile(np.linspace(-30.0, 30.0, length), (rows, 1)) + rng.uniform(-1, 1, (rows, 1))
    elif pattern == "descending":
        values = np.tile(np.linspace(40.0, -60.0, length), (rows, 1)) + rng.uniform(-1, 1, (rows, 1))
    elif pattern == "random":
        values = rng.standard_normal((rows, length)) * rng.choice([1.0, 4.0, 16.0], (rows, 1))
    elif pattern == "wide":
        values = rng.uniform(-1e4, 1e4, (rows, length))
    elif pattern == "underflow":
        # One large score and the rest 80 to 110 below it, around the FP32 normal limit
        values = rng.uniform(-110.0, -80.0, (rows, length))
        values[np.arange(rows), rng.integers(0, length, rows)] = 0.0
    else:
        values = np.full((rows, length), 3.25)
    return values.astype(np.float32)


def exact_fixed_scores(values, scale):
    """Y of every score as Python ints, from the exact c of the scalar rendering."""
    c = ref.score_constant(enc.fp32_bits(scale))
    bits = fm.fp32_to_bits(values)
    out = np.empty(values.shape, dtype=object)
    for index, word in np.ndenumerate(bits):
        out[index] = ref.fixed_score(int(word), c) if c else 0
    return out


def exact_maxima(fixed):
    return [-((-max(row)) // (1 << 24)) for row in fixed]


@dataclass
class RowCase:
    """Worst errors of one case: relative at or above 2^-126, absolute below.

    output is the normalized FP32 result against the float64 softmax, power
    the exact power P * 2^(n - 23) and rounded the unnormalized FP32 result,
    both against float64 2^(Y / 2^24 - M).
    """

    pattern: str
    length: int
    scale: float
    output: check.Errors
    power: check.Errors
    rounded: check.Errors
    max_mismatches: int


def measure_case(pattern, length, scale, seed=0):
    rng = np.random.default_rng([seed, length, PATTERNS.index(pattern), SCALES.index(scale) if scale in SCALES else 9])
    values = scores(pattern, length, ROWS_PER_CASE, rng)
    scale_bits = enc.fp32_bits(scale)
    normalized = smx.compute(values, scale_bits, norm=True)
    output = check.check_output(normalized.values, values, scale)

    # Powers against the exact Y and M
    fixed = exact_fixed_scores(values, scale)
    maxima = exact_maxima(fixed)
    shifted = np.array([[y - (m << 24) for y in row] for row, m in zip(fixed, maxima)], dtype=np.int64)
    power = check.check_powers(smx.pow2_value(shifted), fixed, maxima, rounded=False)
    unnormalized = smx.compute(values, scale_bits, norm=False)
    rounded = check.check_powers(unnormalized.values, fixed, maxima)
    mismatches = int(np.sum(unnormalized.m.astype(np.float64) != np.asarray(maxima, dtype=np.float64)))
    return RowCase(pattern, length, scale, output, power, rounded, mismatches)


def measure_rows(progress=None):
    cases = []
    for scale in SCALES:
        for pattern in PATTERNS:
            for length in LENGTHS:
                cases.append(measure_case(pattern, length, scale))
            if progress:
                progress(pattern, scale)
    return cases


# Tiled attention


@dataclass
class Attention:
    causal: bool
    outputs: int
    worst_ratio: float
    failures: int
    worst_error: float


def quantized(values, fmt=fm.FMT_E4M3):
    codes, scales, _ = quant.quantize_matrix(fmt, values)
    dequantized = fm.decode_elements(fmt, codes) * np.repeat(fm.decode_scales(scales), fm.MX_BLOCK, axis=1)
    return dequantized[:, : values.shape[1]]


def _run(npu, body):
    ring = enc.Ring(0x10_0000, 16)
    ring.add_job(1, body, record_addr=0x20_0000)
    npu.load_ring(ring)
    (result,) = npu.run()
    if result.status != 0:
        raise AssertionError(f"job ended with status {result.status} error 0x{result.error:x}")


def attention(causal=False, queries=64, keys=256, tile=64, dk=128, dv=64, q0=0, seed=5):
    """O of a tiled attention job through the model's SOFTMAX and row-scale VECs.

    The score and output GEMMs are float64 products of the dequantized MXFP8
    operands, rounded once to FP32 (the output GEMM adds the old O before
    that rounding, as acc=1 does).
    """
    rng = np.random.default_rng(seed)
    q = quantized((rng.standard_normal((queries, dk)) * 1.5).astype(np.float32))
    k = quantized((rng.standard_normal((keys, dk)) * 1.5).astype(np.float32))
    v = quantized(rng.standard_normal((keys, dv)).astype(np.float32))
    scale = np.float32(1.0 / math.sqrt(dk))
    masked = None
    if causal:
        masked = np.arange(keys)[None, :] > q0 + np.arange(queries)[:, None]

    # Scratchpad layout
    score_addr, p_addr, p_scale_addr, o_addr, stats_addr = 0x0_0000, 0x1_0000, 0x1_8000, 0x2_0000, 0x3_0000
    score_pitch = 4 * tile
    p_pitch = 32 * -(-tile // 32)
    p_scale_pitch = -(-tile // 32)
    o_pitch = 4 * dv
    npu = Npu()
    npu.spm.write(o_addr, np.zeros((queries, dv), dtype=np.float32).tobytes())
    o = np.zeros((queries, dv), dtype=np.float32)

    # Tiles past the last query row's diagonal are left out, as a runtime would
    tiles = keys // tile
    if causal:
        tiles = min(tiles, (q0 + queries - 1) // tile + 1)
    for j in range(tiles):
        keys_j = slice(j * tile, (j + 1) * tile)
        s = (q @ k[keys_j].T).astype(np.float32)
        npu.spm.write(score_addr, s.tobytes())
        crosses = causal and (j + 1) * tile - 1 > q0
        body = [
            enc.softmax_descriptor(
                queries, tile, score_addr, p_addr, stats_addr, scale=scale, fmt=fm.FMT_E4M3,
                dst_pitch=p_pitch, scale_addr=p_scale_addr, scale_pitch=p_scale_pitch, src_pitch=score_pitch,
                init=int(j == 0), causal=int(crosses), q0=q0, k0=j * tile, flag_mode=1,
            )
        ]
        if j:
            body.append(enc.rowscale_descriptor(enc.ROWSCALE_ALPHA, queries, dv, o_addr, o_addr, stats_addr, src_pitch=o_pitch, dst_pitch=o_pitch, flag_mode=1))
        _run(npu, body)

        # Output GEMM stand-in on the P that SOFTMAX wrote
        p_codes = np.stack([fm.unpack_elements(fm.FMT_E4M3, npu.spm.read(p_addr + r * p_pitch, p_pitch), p_pitch) for r in range(queries)])
        p_scales = np.frombuffer(npu.spm.read(p_scale_addr, queries * p_scale_pitch), np.uint8).reshape(queries, p_scale_pitch)
        p = fm.decode_elements(fm.FMT_E4M3, p_codes) * np.repeat(fm.decode_scales(p_scales), fm.MX_BLOCK, axis=1)
        o = np.frombuffer(npu.spm.read(o_addr, queries * o_pitch), np.float32).reshape(queries, dv)
        o = (o.astype(np.float64) + p[:, :tile] @ v[keys_j]).astype(np.float32)
        npu.spm.write(o_addr, o.tobytes())

    _run(npu, [enc.rowscale_descriptor(enc.ROWSCALE_RECIP, queries, dv, o_addr, o_addr, stats_addr, src_pitch=o_pitch, dst_pitch=o_pitch, flag_mode=1)])
    o = np.frombuffer(npu.spm.read(o_addr, queries * o_pitch), np.float32).reshape(queries, dv).astype(np.float64)

    # Compare with float64 attention within the bound
    visible_keys = tiles * tile
    want, weights, normalizer = check.attention_reference(q, k[:visible_keys], v[:visible_keys], scale, None if masked is None else masked[:, :visible_keys])
    pairs_q = np.repeat(q, visible_keys, axis=0)
    pairs_k = np.tile(k[:visible_keys], (queries, 1))
    score_bound, _ = accuracy.bounds(fm.FMT_E4M3, fm.FMT_E4M3, _pad(pairs_q), _pad(pairs_k))
    score_bound = score_bound.reshape(queries, visible_keys)
    if masked is not None:
        score_bound = np.where(masked[:, :visible_keys], 0.0, score_bound)
    bound = check.attention_bound(weights, normalizer, v[:visible_keys], scale, score_bound.max(axis=1), None if masked is None else masked[:, :visible_keys])
    error = np.abs(o - want)
    ratio = error / bound
    return Attention(causal, o.size, float(ratio.max()), int(np.sum(~(error <= bound))), float(error.max()))


def _pad(values):
    width = 32 * -(-values.shape[1] // 32)
    out = np.zeros((values.shape[0], width))
    out[:, : values.shape[1]] = values
    return out
