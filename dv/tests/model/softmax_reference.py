"""Scalar rendering of the softmax statistics arithmetic in exact rational arithmetic"""

import math
import struct
from fractions import Fraction

NAN = "nan"
POS_INF = "+inf"
NEG_INF = "-inf"
QNAN_BITS = 0x7FC00000
L = 0xB8AA3B29


def decode(bits):
    """FP32 bits as NAN, POS_INF, NEG_INF or an exact Fraction (signed zeros as (0, sign))."""
    sign = bits >> 31
    exponent = (bits >> 23) & 0xFF
    mantissa = bits & 0x7FFFFF
    if exponent == 0xFF:
        if mantissa:
            return NAN
        return NEG_INF if sign else POS_INF
    if exponent == 0:
        value = Fraction(mantissa, 1 << 149)
    else:
        value = Fraction((1 << 23) | mantissa) * Fraction(2) ** (exponent - 150)
    return -value if sign else value


def sign_bit(bits):
    return bits >> 31


def round_fp32(value, negative_zero=False):
    """Bits of an exact Fraction rounded to FP32, ties to even, with subnormals."""
    if value == 0:
        return 0x80000000 if negative_zero else 0
    sign = value < 0
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    quantum_exponent = max(exponent, -126) - 23
    scaled = magnitude / Fraction(2) ** quantum_exponent
    units = math.floor(scaled)
    rest = scaled - units
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and units % 2):
        units += 1
    rounded = units * Fraction(2) ** quantum_exponent
    if rounded >= Fraction(2) ** 128:
        return 0xFF800000 if sign else 0x7F800000
    bits = struct.unpack("<I", struct.pack("<f", float(rounded)))[0]
    return bits | (0x80000000 if sign else 0)


def fp32_add(first, second):
    """IEEE binary32 addition on bits, with the canonical NaN."""
    a, b = decode(first), decode(second)
    if NAN in (a, b) or {a, b} == {POS_INF, NEG_INF}:
        return QNAN_BITS
    if a in (POS_INF, NEG_INF):
        return first
    if b in (POS_INF, NEG_INF):
        return second
    total = a + b
    if total == 0:
        both_negative = sign_bit(first) and sign_bit(second) and a == 0 and b == 0
        return 0x80000000 if both_negative else 0
    return round_fp32(total)


# Scores


def score_constant(scale_bits):
    """c as an exact Fraction."""
    exponent = (scale_bits >> 23) & 0xFF
    significand = (scale_bits & 0x7FFFFF) | ((1 << 23) if exponent else 0)
    if significand == 0:
        return Fraction(0)
    product = significand * L
    drop = max(product.bit_length() - 32, 0)
    kept, rest = divmod(product, 1 << drop)
    half = (1 << drop) >> 1
    if drop and (rest > half or (rest == half and kept % 2)):
        kept += 1
    value = Fraction(kept) * Fraction(2) ** (drop + max(exponent, 1) - 127 - 23 - 31)
    return -value if sign_bit(scale_bits) else value


def fixed_score(x_bits, c):
    """Y of one finite score."""
    product = decode(x_bits) * c
    magnitude = min(math.floor(abs(product) * (1 << 24) + Fraction(1, 2)), (1 << 47) - 1)
    return -magnitude if product < 0 else magnitude


def score_class(x_bits, masked):
    value = decode(x_bits)
    if masked or value == NEG_INF:
        return NEG_INF
    if value in (NAN, POS_INF):
        return value
    return "finite"


# Powers of two


def power(t, table):
    """(P, n) of 2^(T / 2^24)."""
    n = t // (1 << 24)
    u = t - n * (1 << 24)
    segment = u // (1 << 18)
    h = u % (1 << 18)
    c0, c1, c2 = table[segment]
    p1 = c1 + (c2 * h) // (1 << 24)
    p0 = c0 + (p1 * h) // (1 << 24)
    return p0 // (1 << 7), n


# Pairs: M is an int, NEG_INF, POS_INF or NAN; d is FP32 bits


def chunk_pair(ys, classes, table):
    if NAN in classes:
        return NAN, QNAN_BITS
    if POS_INF in classes:
        return POS_INF, QNAN_BITS
    finite = [y for y, kind in zip(ys, classes) if kind == "finite"]
    if not finite:
        return NEG_INF, 0
    m = -((-max(finite)) // (1 << 24))
    total = 0
    for y in finite:
        p, n = power(y - m * (1 << 24), table)
        total += p << (n + 17) if n + 17 >= 0 else p >> -(n + 17)
    assert 0 < total < 1 << 45
    return m, round_fp32(Fraction(total, 1 << 40))


def _below(a, b):
    """a < b with NEG_INF below every integer."""
    if a == NEG_INF:
        return b != NEG_INF
    if b == NEG_INF:
        return False
    return a < b


def _term(m, d, merged):
    if m == merged:
        return d
    if m == NEG_INF:
        return 0
    value = decode(d)
    if value == NAN:
        return QNAN_BITS
    if value in (POS_INF, NEG_INF):
        return d
    # Skip the exact product where it is certainly below 2^-126
    if m - merged < -300:
        return d & 0x80000000
    scaled = value * Fraction(2) ** (m - merged)
    if abs(scaled) < Fraction(2) ** -126:
        return d & 0x80000000
    return round_fp32(scaled)


def merge(first, second):
    (m_a, d_a), (m_b, d_b) = first, second
    if NAN in (m_a, m_b):
        return NAN, QNAN_BITS
    if POS_INF in (m_a, m_b):
        return POS_INF, QNAN_BITS
    merged = m_b if _below(m_a, m_b) else m_a
    return merged, fp32_add(_term(m_a, d_a, merged), _term(m_b, d_b, merged))


def old_max(bits):
    value = decode(bits)
    if value in (NAN, POS_INF, NEG_INF):
        return value
    return max(-(1 << 23), min(1 << 23, math.ceil(value)))


# One row


def row(x_bits, scale_bits, table, init=True, norm=False, masked=None, m_old_bits=0, d_old_bits=0):
    """Results and statistics of one row, all as FP32 bits.

    Returns (results, M', d', alpha, recip).
    """
    cols = len(x_bits)
    masked = masked or [False] * cols
    c = score_constant(scale_bits)
    classes = [score_class(bits, flag) for bits, flag in zip(x_bits, masked)]
    ys = [fixed_score(bits, c) if kind == "finite" else 0 for bits, kind in zip(x_bits, classes)]

    # Chunks into four partials, then the old statistics
    partials = [(NEG_INF, 0)] * 4
    for k in range(-(-cols // 16)):
        span = slice(16 * k, 16 * k + 16)
        partials[k % 4] = merge(partials[k % 4], chunk_pair(ys[span], classes[span], table))
    row_pair = merge(merge(partials[0], partials[1]), merge(partials[2], partials[3]))
    old = (NEG_INF, 0) if init else (old_max(m_old_bits), d_old_bits)
    m_new, d_new = merge(old, row_pair)
    m_old = old[0]

    # Row statistics
    if m_new in (NAN, POS_INF):
        alpha = QNAN_BITS
    elif m_old == m_new:
        alpha = round_fp32(Fraction(1))
    elif m_old == NEG_INF:
        alpha = 0
    else:
        alpha = round_fp32(Fraction(2) ** (m_old - m_new)) if m_old - m_new >= -149 else 0
    d_value = decode(d_new)
    if d_value == NAN:
        recip = QNAN_BITS
    elif d_value in (POS_INF, NEG_INF) or abs(d_value) >= Fraction(2) ** 126:
        recip = d_new & 0x80000000
    elif abs(d_value) < Fraction(2) ** -126:
        recip = 0
    else:
        recip = round_fp32(1 / d_value)

    # Results
    if d_value == NAN:
        results = [QNAN_BITS] * cols
    elif m_new == NEG_INF:
        results = [0] * cols
    else:
        results = []
        for y, kind in zip(ys, classes):
            if kind != "finite":
                results.append(0)
                continue
            p, n = power(y - m_new * (1 << 24), table)
            # P * recip is below 2^150, so these round to zero
            if n < -300:
                results.append(recip & 0x80000000 if norm else 0)
                continue
            value = Fraction(p) * Fraction(2) ** (n - 23)
            if norm:
                r = decode(recip)
                value *= r
                results.append(round_fp32(value, negative_zero=bool(sign_bit(recip))))
            else:
                results.append(round_fp32(value))
    if m_new == NAN:
        m_bits = QNAN_BITS
    elif m_new in (POS_INF, NEG_INF):
        m_bits = 0x7F800000 if m_new == POS_INF else 0xFF800000
    else:
        m_bits = round_fp32(Fraction(m_new))
    return results, m_bits, d_new, alpha, recip
