"""SOFTMAX: row softmax with online normalization"""

from dataclasses import dataclass

import numpy as np

from . import formats as fm
from . import quant
from .errors import ERR_ALIGN, ERR_FIELD, ERR_FORMAT, ERR_RESERVED, ERR_TRAINING, DescriptorError
from .footprint import Footprint
from .vec import FLAG_INVALID, FLAG_SATURATE, apply_flag_mode, bounding, overlapping, read_matrix

LOG2E_Q31 = 0xB8AA3B29
FRACTION_BITS = 24
Y_LIMIT = (1 << 47) - 1
CHUNK = 16
PARTIALS = 4
OLD_MAX_LIMIT = 1 << 23
FP32_MIN_NORMAL = 2.0**-126
RECIP_LARGE = 2.0**126

# Statistics vectors in the order they are stored
STAT_M = 0
STAT_D = 1
STAT_ALPHA = 2
STAT_RECIP = 3
STATS = 4

# Score classes
FINITE = 0
NEG_INF = 1
POS_INF = 2
NAN = 3

# Power-of-two segments in units of 2^-30 (C0, C1, C2)
POW2_TABLE = np.array(
    [
        (1073741824, 744252912, 259341365),
        (1085434113, 752357295, 262165407),
        (1097253716, 760549929, 265020201),
        (1109202025, 768831775, 267906082),
        (1121280443, 777203804, 270823388),
        (1133490387, 785666998, 273772461),
        (1145833288, 794222351, 276753648),
        (1158310594, 802870865, 279767298),
        (1170923770, 811613556, 282813764),
        (1183674294, 820451448, 285893404),
        (1196563662, 829385579, 289006579),
        (1209593386, 838416995, 292153654),
        (1222764994, 847546758, 295334999),
        (1236080032, 856775937, 298550986),
        (1249540061, 866105615, 301801993),
        (1263146660, 875536887, 305088402),
        (1276901425, 885070859, 308410596),
        (1290805970, 894708648, 311768968),
        (1304861926, 904451387, 315163909),
        (1319070940, 914300217, 318595819),
        (1333434681, 924256293, 322065100),
        (1347954833, 934320784, 325572159),
        (1362633099, 944494871, 329117407),
        (1377471200, 954779746, 332701261),
        (1392470878, 965176615, 336324140),
        (1407633892, 975686700, 339986470),
        (1422962020, 986311231, 343688680),
        (1438457060, 997051456, 347431204),
        (1454120831, 1007908635, 351214482),
        (1469955168, 1018884040, 355038957),
        (1485961931, 1029978960, 358905078),
        (1502142995, 1041194696, 362813298),
        (1518500260, 1052532562, 366764076),
        (1535035644, 1063993891, 370757875),
        (1551751086, 1075580024, 374795163),
        (1568648547, 1087292323, 378876415),
        (1585730010, 1099132160, 383002108),
        (1602997478, 1111100925, 387172728),
        (1620452976, 1123200020, 391388763),
        (1638098552, 1135430867, 395650707),
        (1655936276, 1147794898, 399959061),
        (1673968239, 1160293565, 404314329),
        (1692196558, 1172928334, 408717023),
        (1710623371, 1185700686, 413167660),
        (1729250838, 1198612120, 417666761),
        (1748081145, 1211664150, 422214854),
        (1767116501, 1224858308, 426812472),
        (1786359138, 1238196140, 431460155),
        (1805811313, 1251679212, 436158448),
        (1825475309, 1265309105, 440907902),
        (1845353432, 1279087418, 445709075),
        (1865448014, 1293015767, 450562528),
        (1885761411, 1307095785, 455468832),
        (1906296006, 1321329125, 460428563),
        (1927054209, 1335717456, 465442301),
        (1948038453, 1350262465, 470510636),
        (1969251201, 1364965859, 475634160),
        (1990694941, 1379829363, 480813477),
        (2012372187, 1394854720, 486049192),
        (2034285484, 1410043692, 491341921),
        (2056437400, 1425398061, 496692284),
        (2078830535, 1440919628, 502100908),
        (2101467516, 1456610214, 507568429),
        (2124350997, 1472471660, 513095486),
    ],
    dtype=np.int64,
)


def vector_bytes(rows):
    """V: bytes from one statistics vector to the next."""
    return -(-4 * rows // 32) * 32


def vector_addr(stats_addr, rows, stat):
    return stats_addr + stat * vector_bytes(rows)


def stats_range(stats_addr, rows):
    return stats_addr, stats_addr + STATS * vector_bytes(rows)


# Fixed-point scores


def _round_half_even_shift(value, shift):
    if shift <= 0:
        return value << -shift
    quotient = value >> shift
    remainder = value & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def score_constant(scale_bits):
    """c = scale * log2(e) as (sign, significand, exponent), c = significand * 2^exponent."""
    scale_bits = int(scale_bits) & 0xFFFFFFFF
    sign = scale_bits >> 31
    exponent_field = (scale_bits >> 23) & 0xFF
    significand = scale_bits & 0x7FFFFF
    if exponent_field:
        significand |= 1 << 23
    if significand == 0:
        return sign, 0, 0
    product = significand * LOG2E_Q31
    excess = max(product.bit_length() - 32, 0)
    rounded = _round_half_even_shift(product, excess)
    return sign, rounded, excess + max(exponent_field, 1) - 127 - 23 - 31


def classify(scores, causal=False, q0=0, k0=0):
    """Class of every score, with masked scores taken as -Inf."""
    bits = fm.fp32_to_bits(scores).astype(np.int64)
    exponent_field = (bits >> 23) & 0xFF
    mantissa = bits & 0x7FFFFF
    classes = np.full(bits.shape, FINITE, dtype=np.int8)
    special = exponent_field == 0xFF
    classes[special & (mantissa != 0)] = NAN
    classes[special & (mantissa == 0) & (bits >> 31 == 0)] = POS_INF
    classes[special & (mantissa == 0) & (bits >> 31 == 1)] = NEG_INF
    if causal:
        rows, cols = bits.shape
        masked = k0 + np.arange(cols)[None, :] > q0 + np.arange(rows)[:, None]
        classes[masked] = NEG_INF
    return classes


def fixed_scores(scores, scale_bits):
    """Y of every score in units of 2^-24, ties away from zero, limited to 2^47 - 1.

    Only the values at finite scores mean anything.
    """
    sign_c, significand_c, exponent_c = score_constant(scale_bits)
    bits = fm.fp32_to_bits(scores).astype(np.int64)
    exponent_field = (bits >> 23) & 0xFF
    significand = bits & 0x7FFFFF
    significand = np.where((exponent_field > 0) & (exponent_field < 0xFF), significand | (1 << 23), significand)
    significand = np.where(exponent_field == 0xFF, 0, significand)
    product = significand * np.int64(significand_c)
    shift = np.maximum(exponent_field, 1) - 150 + exponent_c + FRACTION_BITS

    # Scale up, saturating before the shift can overflow
    left = np.clip(shift, 0, 63)
    saturated = (shift >= 0) & (product > (Y_LIMIT >> left))
    up = np.left_shift(np.where(saturated, 0, product), np.where(saturated, 0, left))

    # Scale down with the nearest integer, ties away from zero
    right = np.clip(-shift, 1, 62)
    down = (product + (np.int64(1) << (right - 1))) >> right
    down = np.where(-shift > 62, 0, down)

    magnitude = np.where(shift >= 0, np.where(saturated, Y_LIMIT, up), down)
    magnitude = np.minimum(magnitude, Y_LIMIT)
    negative = (bits >> 31) ^ sign_c
    return np.where(negative == 1, -magnitude, magnitude)


# Powers of two


def pow2(t):
    """(P, n) with 2^(T / 2^24) taken as P * 2^(n - 23), for integers T <= 0."""
    t = np.asarray(t, dtype=np.int64)
    n = t >> FRACTION_BITS
    u = t & ((1 << FRACTION_BITS) - 1)
    segment = u >> 18
    h = u & ((1 << 18) - 1)
    c0 = POW2_TABLE[segment, 0]
    c1 = POW2_TABLE[segment, 1]
    c2 = POW2_TABLE[segment, 2]
    p1 = c1 + ((c2 * h) >> 24)
    p0 = c0 + ((p1 * h) >> 24)
    return p0 >> 7, n


def pow2_value(t):
    """The power P * 2^(n - 23) as float64, exact."""
    significand, n = pow2(t)
    return np.ldexp(significand.astype(np.float64), np.maximum(n - 23, -400))


# Partial pairs


def _term(m, d, merged):
    """d of a pair brought to the merged maximum, flushed below 2^-126."""
    same = m == merged
    empty = np.isneginf(m) & ~same
    with np.errstate(invalid="ignore"):
        step = np.where(np.isfinite(m) & np.isfinite(merged), m - merged, 0.0)
    scaled = np.ldexp(d.astype(np.float64), np.maximum(step, -1100).astype(np.int64))
    tiny = np.isfinite(scaled) & (np.abs(scaled) < FP32_MIN_NORMAL)
    scaled = np.where(tiny, np.copysign(0.0, d.astype(np.float64)), scaled)
    term = np.where(same, d.astype(np.float64), np.where(empty, 0.0, scaled))
    return term.astype(np.float32)


def merge(m_a, d_a, m_b, d_b):
    """The merge A + B of two (M, d) pairs; M as float64 integers or infinities, d FP32."""
    m_a = np.asarray(m_a, dtype=np.float64)
    m_b = np.asarray(m_b, dtype=np.float64)
    d_a = np.asarray(d_a, dtype=np.float32)
    d_b = np.asarray(d_b, dtype=np.float32)
    nan = np.isnan(m_a) | np.isnan(m_b)
    infinite = ~nan & (np.isposinf(m_a) | np.isposinf(m_b))
    merged = np.where(nan | infinite, 0.0, np.maximum(np.where(nan, 0.0, m_a), np.where(nan, 0.0, m_b)))
    with np.errstate(invalid="ignore", over="ignore"):
        d = _term(m_a, d_a, merged) + _term(m_b, d_b, merged)
    merged = np.where(nan, np.nan, np.where(infinite, np.inf, merged))
    d = np.where(nan | infinite, np.float32(np.nan), d).astype(np.float32)
    return merged, d


def chunk_pairs(y, classes):
    """(Mc, dc) of every chunk of 16 scores; y and classes have shape (rows, cols)."""
    rows, cols = classes.shape
    chunks = -(-cols // CHUNK)
    padded_classes = np.full((rows, chunks * CHUNK), NEG_INF, dtype=np.int8)
    padded_classes[:, :cols] = classes
    padded_y = np.zeros((rows, chunks * CHUNK), dtype=np.int64)
    padded_y[:, :cols] = y
    padded_classes = padded_classes.reshape(rows, chunks, CHUNK)
    padded_y = padded_y.reshape(rows, chunks, CHUNK)

    finite = padded_classes == FINITE
    has_finite = finite.any(axis=-1)
    top = np.where(finite, padded_y, -Y_LIMIT).max(axis=-1)
    m = -((-top) >> FRACTION_BITS)

    # Sum the powers truncated to 2^-40
    significand, n = pow2(np.where(finite, padded_y - (m[..., None] << FRACTION_BITS), 0))
    shift = n + 17
    terms = np.where(shift >= 0, significand << np.clip(shift, 0, 17), significand >> np.clip(-shift, 0, 63))
    total = np.where(finite, terms, 0).sum(axis=-1)
    d = np.ldexp(total.astype(np.float64), -40).astype(np.float32)

    m = np.where(has_finite, m.astype(np.float64), -np.inf)
    d = np.where(has_finite, d, np.float32(0.0))
    has_inf = (padded_classes == POS_INF).any(axis=-1)
    has_nan = (padded_classes == NAN).any(axis=-1)
    m = np.where(has_inf, np.inf, m)
    m = np.where(has_nan, np.nan, m)
    d = np.where(has_inf | has_nan, np.float32(np.nan), d).astype(np.float32)
    return m, d


def row_pairs(chunk_m, chunk_d):
    """(p0 + p1) + (p2 + p3) over four partials, chunk k merged into partial k mod 4."""
    rows, chunks = chunk_m.shape
    partial_m = np.full((rows, PARTIALS), -np.inf)
    partial_d = np.zeros((rows, PARTIALS), dtype=np.float32)
    for first in range(0, chunks, PARTIALS):
        width = min(PARTIALS, chunks - first)
        group = slice(first, first + width)
        partial_m[:, :width], partial_d[:, :width] = merge(partial_m[:, :width], partial_d[:, :width], chunk_m[:, group], chunk_d[:, group])
    low = merge(partial_m[:, 0], partial_d[:, 0], partial_m[:, 1], partial_d[:, 1])
    high = merge(partial_m[:, 2], partial_d[:, 2], partial_m[:, 3], partial_d[:, 3])
    return merge(*low, *high)


def old_max(m_old):
    """ceil(M_old) limited to -2^23 .. 2^23; infinities and NaN as they are."""
    m_old = np.asarray(m_old, dtype=np.float32).astype(np.float64)
    with np.errstate(invalid="ignore"):
        ceiling = np.clip(np.ceil(m_old), -OLD_MAX_LIMIT, OLD_MAX_LIMIT) + 0.0
    return np.where(np.isfinite(m_old), ceiling, m_old)


# Row statistics and results


def alpha_of(m_old, m_new):
    same = m_old == m_new
    with np.errstate(invalid="ignore"):
        step = np.where(np.isfinite(m_old) & np.isfinite(m_new), m_old - m_new, 0.0)
    power = np.where(step < -149, 0.0, np.ldexp(1.0, np.maximum(step, -200).astype(np.int64)))
    alpha = np.where(np.isneginf(m_old), 0.0, power)
    alpha = np.where(same, 1.0, alpha)
    alpha = np.where(np.isnan(m_new) | np.isposinf(m_new), np.nan, alpha)
    return alpha.astype(np.float32)


def recip_of(d):
    d = np.asarray(d, dtype=np.float32)
    magnitude = np.abs(d.astype(np.float64))
    with np.errstate(divide="ignore", invalid="ignore", over="ignore"):
        quotient = np.float32(1.0) / d
    recip = np.where(magnitude >= RECIP_LARGE, np.copysign(np.float32(0.0), d), quotient)
    recip = np.where(magnitude < FP32_MIN_NORMAL, np.float32(0.0), recip)
    return np.where(np.isnan(d), np.float32(np.nan), recip).astype(np.float32)


def canonical(values):
    bits = fm.fp32_to_bits(np.asarray(values, dtype=np.float32)).copy()
    bits[fm.fp32_is_nan(bits)] = fm.FP32_QNAN
    return fm.bits_to_fp32(bits)


@dataclass
class Result:
    """Everything one SOFTMAX computes, before MX conversion.

    values holds the FP32 results (rows, cols), and m, d, alpha and recip the
    FP32 statistics of every row. invalid marks the rows whose d' is NaN.
    """

    values: np.ndarray
    m: np.ndarray
    d: np.ndarray
    alpha: np.ndarray
    recip: np.ndarray
    invalid: np.ndarray


def compute(scores, scale_bits, init=True, norm=False, causal=False, q0=0, k0=0, m_old=None, d_old=None):
    """SOFTMAX of an FP32 score matrix; scale_bits is the FP32 bit pattern of scale."""
    scores = np.asarray(scores, dtype=np.float32)
    if scores.ndim == 1:
        scores = scores[None, :]
    rows, cols = scores.shape
    classes = classify(scores, causal, q0, k0)
    y = fixed_scores(scores, scale_bits)

    # Merge the chunks, then the old statistics
    row_m, row_d = row_pairs(*chunk_pairs(y, classes))
    if init:
        old_m = np.full(rows, -np.inf)
        old_d = np.zeros(rows, dtype=np.float32)
    else:
        old_m = old_max(m_old)
        old_d = np.asarray(d_old, dtype=np.float32)
    new_m, new_d = merge(old_m, old_d, row_m, row_d)
    alpha = alpha_of(old_m, new_m)
    recip = recip_of(new_d)

    # Form every finite score's power against M'
    finite = classes == FINITE
    live = np.isfinite(new_m)
    top = np.where(live, new_m, 0.0).astype(np.int64)
    significand, n = pow2(np.where(finite & live[:, None], y - (top[:, None] << FRACTION_BITS), 0))
    if norm:
        recip_bits = fm.fp32_to_bits(recip).astype(np.int64)
        recip_field = (recip_bits >> 23) & 0xFF
        recip_significand = np.where(recip_field > 0, (recip_bits & 0x7FFFFF) | (1 << 23), 0)
        recip_exponent = np.maximum(recip_field, 1) - 127
        exponent = n - 23 + recip_exponent[:, None] - 23
        magnitude = np.ldexp((significand * recip_significand[:, None]).astype(np.float64), np.maximum(exponent, -400))
        value = np.where((recip_bits >> 31 == 1)[:, None], -magnitude, magnitude)
    else:
        value = np.ldexp(significand.astype(np.float64), np.maximum(n - 23, -400))
    values = np.where(finite, value, 0.0).astype(np.float32)
    values[~live] = np.float32(0.0)
    invalid = np.isnan(new_d)
    values[invalid] = np.float32(np.nan)

    stored_m = canonical(new_m.astype(np.float32))
    return Result(canonical(values), stored_m, canonical(new_d), canonical(alpha), canonical(recip), invalid)


# Descriptor handling


def is_mx(desc):
    return desc.fmt != fm.FMT_FP32


def result_row_bytes(desc):
    if is_mx(desc):
        return quant.block_bytes(desc.fmt) * blocks_per_row(desc)
    return 4 * desc.cols


def blocks_per_row(desc):
    return -(-desc.cols // fm.MX_BLOCK)


def _ranges(desc):
    """Bounding ranges of the source, elements, scales (MX) and statistics."""
    ranges = {
        "source": bounding(desc.src_addr, desc.src_pitch, desc.rows, 4 * desc.cols),
        "elements": bounding(desc.dst_addr, desc.dst_pitch, desc.rows, result_row_bytes(desc)),
        "stats": stats_range(desc.stats_addr, desc.rows),
    }
    if is_mx(desc):
        ranges["scales"] = bounding(desc.scale_addr, desc.scale_pitch, desc.rows, blocks_per_row(desc))
    return ranges


def check(desc, ctx):
    if desc.reserved_nonzero():
        raise DescriptorError(ERR_RESERVED, "reserved field")
    if not ctx.training and desc.round:
        raise DescriptorError(ERR_TRAINING, "stochastic rounding")
    if desc.fmt == fm.FMT_BF16 or desc.fmt > fm.FMT_FP32:
        raise DescriptorError(ERR_FORMAT, "result format")

    if desc.rows == 0 or desc.cols == 0 or desc.flag_mode == 3:
        raise DescriptorError(ERR_FIELD, "empty matrix or flag_mode 3")
    if not np.isfinite(fm.bits_to_fp32(desc.scale)):
        raise DescriptorError(ERR_FIELD, "scale is an infinity or NaN")
    if desc.rows > 1 and (desc.dst_pitch < result_row_bytes(desc) or (is_mx(desc) and desc.scale_pitch < blocks_per_row(desc))):
        raise DescriptorError(ERR_FIELD, "result rows overlap")
    ranges = _ranges(desc)
    # The statistics vectors end 4 * rows bytes into the last one
    last_stats = vector_addr(desc.stats_addr, desc.rows, STAT_RECIP) + 4 * desc.rows
    ends = [hi for name, (_, hi) in ranges.items() if name != "stats"] + [last_stats]
    if max(ends) > ctx.spm_bytes:
        raise DescriptorError(ERR_FIELD, "range past the scratchpad")
    if any(overlapping(ranges["stats"], other) for name, other in ranges.items() if name != "stats"):
        raise DescriptorError(ERR_FIELD, "statistics overlap the source or the result")

    if any(value % 32 for value in (desc.src_addr, desc.src_pitch, desc.dst_addr, desc.dst_pitch, desc.stats_addr)):
        raise DescriptorError(ERR_ALIGN, "address or pitch not a multiple of 32")


def footprint(desc, ctx):
    """Exact bytes: scores and old statistics read, results and statistics written."""
    row_bytes = result_row_bytes(desc)
    reads = [(desc.src_addr + r * desc.src_pitch, desc.src_addr + r * desc.src_pitch + 4 * desc.cols) for r in range(desc.rows)]
    writes = [(desc.dst_addr + r * desc.dst_pitch, desc.dst_addr + r * desc.dst_pitch + row_bytes) for r in range(desc.rows)]
    if is_mx(desc):
        nb = blocks_per_row(desc)
        writes += [(desc.scale_addr + r * desc.scale_pitch, desc.scale_addr + r * desc.scale_pitch + nb) for r in range(desc.rows)]
    for stat in range(STATS):
        start = vector_addr(desc.stats_addr, desc.rows, stat)
        writes.append((start, start + 4 * desc.rows))
        if not desc.init and stat in (STAT_M, STAT_D):
            reads.append((start, start + 4 * desc.rows))
    return Footprint(spm_read=reads, spm_write=writes)


def undefined_result(desc):
    """True when the result overlaps the source other than exactly, or the elements overlap the scales."""
    ranges = _ranges(desc)
    same = desc.dst_addr == desc.src_addr and (desc.rows == 1 or desc.dst_pitch == desc.src_pitch)
    if overlapping(ranges["source"], ranges["elements"]) and (is_mx(desc) or not same):
        return True
    if is_mx(desc):
        return overlapping(ranges["source"], ranges["scales"]) or overlapping(ranges["elements"], ranges["scales"])
    return False


def read_vector(spm, addr, rows):
    values, defined = read_matrix(spm, addr, 0, 1, rows)
    return values[0], defined[0]


def execute(desc, ctx):
    scores, defined = read_matrix(ctx.spm, desc.src_addr, desc.src_pitch, desc.rows, desc.cols)
    row_defined = defined.all(axis=1)
    m_old = d_old = None
    if not desc.init:
        m_old, m_defined = read_vector(ctx.spm, vector_addr(desc.stats_addr, desc.rows, STAT_M), desc.rows)
        d_old, d_defined = read_vector(ctx.spm, vector_addr(desc.stats_addr, desc.rows, STAT_D), desc.rows)
        row_defined &= m_defined & d_defined
    result = compute(scores, desc.scale, bool(desc.init), bool(desc.norm), bool(desc.causal), desc.q0, desc.k0, m_old, d_old)

    # Write the results
    flags = FLAG_INVALID if result.invalid.any() else 0
    result_defined = row_defined & (not undefined_result(desc))
    if is_mx(desc):
        nb = blocks_per_row(desc)
        random = None
        if desc.round:
            random = quant.row_random_words(ctx.seed, ctx.position, desc.rows, nb * fm.MX_BLOCK)
        codes, scales, quant_flags = quant.quantize_matrix(desc.fmt, result.values, 0, bool(desc.round), random)
        flags |= quant_flags & FLAG_SATURATE
        block_bytes = quant.block_bytes(desc.fmt)
        for r in range(desc.rows):
            data = fm.pack_elements(desc.fmt, codes[r])
            ctx.spm.write(desc.dst_addr + r * desc.dst_pitch, data[: nb * block_bytes], np.repeat(result_defined[r], nb * block_bytes))
            ctx.spm.write(desc.scale_addr + r * desc.scale_pitch, scales[r].astype(np.uint8).tobytes(), np.repeat(result_defined[r], nb))
    else:
        for r in range(desc.rows):
            ctx.spm.write(desc.dst_addr + r * desc.dst_pitch, result.values[r].tobytes(), np.repeat(result_defined[r], 4 * desc.cols))

    # Write the statistics
    for stat, vector in enumerate((result.m, result.d, result.alpha, result.recip)):
        ctx.spm.write(vector_addr(desc.stats_addr, desc.rows, stat), vector.astype(np.float32).tobytes(), np.repeat(row_defined, 4))
    return apply_flag_mode(flags, desc.flag_mode)
