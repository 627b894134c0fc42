"""PE arithmetic: block sums in the 28-bit window and FP32 accumulation"""

from dataclasses import dataclass

import numpy as np

from . import formats as fm

WINDOW_TOP = 22
MXINT8_EMAX = -12
FP32_OVERFLOW = 2.0**128

# Significand width w of each element format
SIGNIFICAND_BITS = {
    fm.FMT_MXINT8: 8,
    fm.FMT_E5M2: 3,
    fm.FMT_E4M3: 4,
    fm.FMT_E3M2: 3,
    fm.FMT_E2M3: 4,
    fm.FMT_E2M1: 2,
    fm.FMT_BF16: 8,
}


def fraction_bits(fmt_a, fmt_b):
    """F of the pair: the window's least significant bit weighs 2^(e_max - F)."""
    return WINDOW_TOP - SIGNIFICAND_BITS[fmt_a] - SIGNIFICAND_BITS[fmt_b]


def block_size(fmt_a, fmt_b):
    return 4 if fmt_a == fm.FMT_BF16 else fm.MX_BLOCK


def legal_pair(fmt_a, fmt_b):
    if fmt_a == fm.FMT_MXINT8 or fmt_b == fm.FMT_MXINT8:
        return fmt_a == fmt_b
    if fmt_a == fm.FMT_BF16 or fmt_b == fm.FMT_BF16:
        return fmt_a == fmt_b
    return fmt_a in fm.FLOAT_FORMATS and fmt_b in fm.FLOAT_FORMATS


# FP32 rounding of an exact sum


def _as_wide(values32):
    """float32 to float64, with infinities replaced by +-2^128 for neighbour arithmetic."""
    wide = values32.astype(np.float64)
    return np.where(np.isinf(wide), np.copysign(FP32_OVERFLOW, wide), wide)


def fp32_add_exact(phase, value):
    """round(phase + value) into FP32 with RNE, for FP32 phase and exact float64 value.

    value must be exact in float64 (a block value always is). The float64 sum
    is corrected where it lands exactly on an FP32 midpoint but the exact sum
    does not, so the result is the correctly rounded exact sum. NaN results are
    the canonical NaN.
    """
    phase = np.asarray(phase, dtype=np.float32)
    value = np.asarray(value, dtype=np.float64)
    with np.errstate(all="ignore"):
        wide = phase.astype(np.float64)
        total = wide + value
        back = total - wide
        error = (wide - (total - back)) + (value - back)
        rounded = total.astype(np.float32)
    finite = np.isfinite(total) & np.isfinite(error)
    rounded_wide = _as_wide(rounded)
    up = np.nextafter(rounded, np.float32(np.inf))
    down = np.nextafter(rounded, np.float32(-np.inf))
    other = np.where(total > rounded_wide, up, down).astype(np.float32)
    other_wide = _as_wide(other)
    midpoint = (rounded_wide + other_wide) / 2
    tie = finite & (total != rounded_wide) & (total == midpoint) & (error != 0)
    pick_upper = error > 0
    upper = np.where(other_wide > rounded_wide, other, rounded)
    lower = np.where(other_wide > rounded_wide, rounded, other)
    rounded = np.where(tie, np.where(pick_upper, upper, lower), rounded).astype(np.float32)
    bits = rounded.view(np.uint32).copy()
    bits[np.isnan(rounded)] = fm.FP32_QNAN
    return bits.view(np.float32)


# Block values


@dataclass
class BlockTerms:
    """Products of blocks in integer form, shape (..., blocks, block size)."""

    sign: np.ndarray
    significand: np.ndarray
    exponent: np.ndarray
    nan: np.ndarray
    inf: np.ndarray
    zero_times_inf: np.ndarray


def _products(fmt_a, fmt_b, a_codes, b_codes):
    sa, ma, xa, nan_a, inf_a = fm.decompose(fmt_a, a_codes)
    sb, mb, xb, nan_b, inf_b = fm.decompose(fmt_b, b_codes)
    zero_a = (ma == 0) & ~nan_a & ~inf_a
    zero_b = (mb == 0) & ~nan_b & ~inf_b
    return BlockTerms(
        sign=sa ^ sb,
        significand=ma * mb,
        exponent=xa + xb,
        nan=nan_a | nan_b,
        inf=(inf_a | inf_b),
        zero_times_inf=(inf_a & zero_b) | (inf_b & zero_a),
    )


def block_values(fmt_a, fmt_b, a_codes, b_codes, a_scales=None, b_scales=None, size=None):
    """Exact value of every block, as float64 (NaN and infinities included).

    a_codes and b_codes have shape (..., K) with K a multiple of the block
    size. Scales have shape (..., K / size) and are ignored for BF16. size
    defaults to the block of the pair; a sparse block passes its 16 stored
    products with size 16.
    """
    size = block_size(fmt_a, fmt_b) if size is None else size
    a_codes = np.asarray(a_codes, dtype=np.int64)
    b_codes = np.asarray(b_codes, dtype=np.int64)
    shape = a_codes.shape[:-1] + (a_codes.shape[-1] // size, size)
    terms = _products(fmt_a, fmt_b, a_codes.reshape(shape), b_codes.reshape(shape))
    frac = fraction_bits(fmt_a, fmt_b)

    usable = (terms.significand > 0) & ~terms.nan & ~terms.inf
    if fmt_a == fm.FMT_MXINT8:
        e_max = np.full(shape[:-1], MXINT8_EMAX, dtype=np.int64)
    else:
        e_max = np.where(usable, terms.exponent, np.iinfo(np.int64).min // 2).max(axis=-1)
    any_usable = usable.any(axis=-1)

    shift = terms.exponent - e_max[..., None] + frac
    left = np.clip(shift, 0, 62)
    right = np.clip(-shift, 0, 62)
    aligned = np.where(shift >= 0, terms.significand << left, terms.significand >> right)
    aligned = np.where(usable, aligned, 0)
    window_sum = np.where(terms.sign == 1, -aligned, aligned).sum(axis=-1)

    exponent = e_max - frac
    if fmt_a != fm.FMT_BF16:
        a_scales = np.asarray(a_scales, dtype=np.int64)
        b_scales = np.asarray(b_scales, dtype=np.int64)
        exponent = exponent + a_scales + b_scales - 2 * fm.E8M0_BIAS
    values = np.where(any_usable, np.ldexp(window_sum.astype(np.float64), np.where(any_usable, exponent, 0)), 0.0)
    values = np.where(values == 0, 0.0, values)

    nan = terms.nan.any(axis=-1) | terms.zero_times_inf.any(axis=-1)
    if fmt_a != fm.FMT_BF16:
        nan |= (a_scales == fm.E8M0_NAN) | (b_scales == fm.E8M0_NAN)
    inf_product = terms.inf & ~terms.nan & ~terms.zero_times_inf
    positive_inf = (inf_product & (terms.sign == 0)).any(axis=-1)
    negative_inf = (inf_product & (terms.sign == 1)).any(axis=-1)
    nan |= positive_inf & negative_inf
    values = np.where(positive_inf, np.inf, values)
    values = np.where(negative_inf, -np.inf, values)
    return np.where(nan, np.nan, values)


def depthwise_values(fmt_a, fmt_b, a_codes, b_codes, a_scales=None, b_scales=None):
    """Exact value of single-product depthwise blocks, elementwise."""
    terms = _products(fmt_a, fmt_b, np.asarray(a_codes, dtype=np.int64), np.asarray(b_codes, dtype=np.int64))
    exponent = terms.exponent
    nan = terms.nan | terms.zero_times_inf
    if fmt_a != fm.FMT_BF16:
        a_scales = np.asarray(a_scales, dtype=np.int64)
        b_scales = np.asarray(b_scales, dtype=np.int64)
        exponent = exponent + a_scales + b_scales - 2 * fm.E8M0_BIAS
        nan |= (a_scales == fm.E8M0_NAN) | (b_scales == fm.E8M0_NAN)
    magnitude = np.ldexp(terms.significand.astype(np.float64), exponent)
    values = np.where(terms.sign == 1, -magnitude, magnitude)
    values = np.where(terms.significand == 0, 0.0, values)
    inf_product = terms.inf & ~nan
    values = np.where(inf_product, np.where(terms.sign == 1, -np.inf, np.inf), values)
    return np.where(nan, np.nan, values)


# Accumulation


@dataclass
class DotResult:
    bits: np.ndarray
    phases: np.ndarray
    blocks: np.ndarray

    @property
    def values(self):
        return self.bits.view(np.float32)


def accumulate(blocks, init=None):
    """Merge block values into two phases and add them, as the PE and drain do.

    blocks has shape (..., n); block b goes to phase b mod 2. init holds the
    FP32 bits of phase 0's starting value (acc=load) or is None for +0.
    Returns (result bits, phase bits of shape (..., 2)).
    """
    blocks = np.asarray(blocks, dtype=np.float64)
    shape = blocks.shape[:-1]
    phase0 = np.zeros(shape, dtype=np.float32)
    if init is not None:
        phase0 = np.broadcast_to(np.asarray(init, dtype=np.uint32), shape).copy().view(np.float32)
    phase1 = np.zeros(shape, dtype=np.float32)
    for index in range(blocks.shape[-1]):
        if index % 2 == 0:
            phase0 = fp32_add_exact(phase0, blocks[..., index])
        else:
            phase1 = fp32_add_exact(phase1, blocks[..., index])
    result = fp32_add_exact(phase0, phase1.astype(np.float64))
    phases = np.stack([phase0.view(np.uint32), phase1.view(np.uint32)], axis=-1)
    return result.view(np.uint32), phases


def dot(fmt_a, fmt_b, a_codes, b_codes, a_scales=None, b_scales=None, init=None):
    """FP32 result of dot products of element codes, bit-exact.

    a_codes and b_codes have shape (..., K) with K a multiple of 32 (4 for
    BF16), and elements past the real K already set to 0. Scales have shape
    (..., K / 32). init is the FP32 bits of phase 0 for acc=load, or None.
    """
    blocks = block_values(fmt_a, fmt_b, a_codes, b_codes, a_scales, b_scales)
    bits, phases = accumulate(blocks, init)
    return DotResult(bits=bits, phases=phases, blocks=blocks)


def dot_values(fmt_a, fmt_b, a_values, b_values, a_scale_exps=None, b_scale_exps=None, init=None):
    """dot() for element values on the format grid and unbiased scale exponents."""
    a_codes = fm.encode_elements(fmt_a, a_values)
    b_codes = fm.encode_elements(fmt_b, b_values)
    a_scales = None if a_scale_exps is None else fm.encode_scale_exponents(a_scale_exps)
    b_scales = None if b_scale_exps is None else fm.encode_scale_exponents(b_scale_exps)
    return dot(fmt_a, fmt_b, a_codes, b_codes, a_scales, b_scales, init)


def block_value(fmt_a, fmt_b, a_codes, b_codes, a_scale=127, b_scale=127):
    """Exact value of one block of 32 (or 4 for BF16) element codes."""
    return float(block_values(fmt_a, fmt_b, np.asarray(a_codes)[None], np.asarray(b_codes)[None], np.array([[a_scale]]), np.array([[b_scale]]))[0, 0])
