"""Softmax row statistics arithmetic, written from the specification.

FP32 values are handled as bit patterns and evaluated with exact fractions,
so every rounding is one explicit RNE step. A maximum is an int, or one of
the strings '-inf', '+inf' and 'nan'. A pair is a tuple (M, d bits).
"""

import math
from fractions import Fraction

QNAN = 0x7FC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
ONE = 0x3F800000
M_LIMIT = 1 << 23
EMPTY = ("-inf", 0)
MIN_NORMAL = Fraction(1, 1 << 126)


def is_nan(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def is_inf(bits):
    return bits & 0x7FFFFFFF == POS_INF


def is_zero(bits):
    return bits & 0x7FFFFFFF == 0


def sign_of(bits):
    return bits >> 31


def value(bits):
    """Exact value of a finite FP32 pattern."""
    exp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    assert exp != 0xFF
    mag = Fraction(frac, 1 << 149) if exp == 0 else Fraction((1 << 23) | frac) * Fraction(2) ** (exp - 150)
    return -mag if sign_of(bits) else mag


def round_fp32(x):
    """RNE of a nonzero exact value to FP32, with subnormals and overflow to infinity."""
    assert x != 0
    sign = 1 if x < 0 else 0
    mag = -x if x < 0 else x
    exp = mag.numerator.bit_length() - mag.denominator.bit_length()
    if Fraction(2) ** exp > mag:
        exp -= 1
    exp = max(exp, -126)
    scaled = mag / Fraction(2) ** (exp - 23)
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole & 1):
        whole += 1
    if whole == 1 << 24:
        whole >>= 1
        exp += 1
    if whole < 1 << 23:
        return (sign << 31) | whole
    field = exp + 127
    if field >= 255:
        return (sign << 31) | POS_INF
    return (sign << 31) | (field << 23) | (whole - (1 << 23))


def fadd(a, b):
    """IEEE 754 binary32 addition, RNE, with the canonical NaN."""
    if is_nan(a) or is_nan(b):
        return QNAN
    if is_inf(a) and is_inf(b):
        return a if sign_of(a) == sign_of(b) else QNAN
    if is_inf(a):
        return a
    if is_inf(b):
        return b
    total = value(a) + value(b)
    if total == 0:
        return 0x80000000 if (a == 0x80000000 and b == 0x80000000) else 0
    return round_fp32(total)


def scale_down(d, shift):
    """d * 2^-shift for shift >= 1, with a finite result below 2^-126 made a signed zero."""
    if is_nan(d) or is_inf(d) or is_zero(d):
        return d
    if shift > 300:
        return d & 0x80000000
    exact = value(d) / Fraction(2) ** shift
    if abs(exact) < MIN_NORMAL:
        return d & 0x80000000
    return round_fp32(exact)


def max_key(m):
    return -math.inf if m == "-inf" else m


def merge(a, b):
    """The pair operation A + B."""
    (ma, da), (mb, db) = a, b
    if "nan" in (ma, mb):
        return ("nan", QNAN)
    if "+inf" in (ma, mb):
        return ("+inf", QNAN)
    m = ma if max_key(ma) >= max_key(mb) else mb

    def term(mx, d):
        if mx == m:
            return d
        if mx == "-inf":
            return 0
        return scale_down(d, m - mx)

    return (m, fadd(term(ma, da), term(mb, db)))


def partials(chunks):
    """The four partial pairs of a row of chunk pairs."""
    parts = [EMPTY] * 4
    for k, chunk in enumerate(chunks):
        parts[k % 4] = merge(parts[k % 4], chunk)
    return parts


def old_max(bits):
    """An old FP32 maximum as a maximum: the ceiling, limited to +-2^23."""
    if is_nan(bits):
        return "nan"
    if is_inf(bits):
        return "-inf" if sign_of(bits) else "+inf"
    ceiling = math.ceil(value(bits))
    return max(-M_LIMIT, min(M_LIMIT, ceiling))


def alpha(m_old, m_new):
    if m_new in ("nan", "+inf"):
        return QNAN
    if m_old == m_new:
        return ONE
    if m_old == "-inf":
        return 0
    diff = m_old - m_new
    if diff >= -126:
        return (diff + 127) << 23
    if diff >= -149:
        return 1 << (diff + 149)
    return 0


def recip(d):
    if is_nan(d):
        return QNAN
    field = (d >> 23) & 0xFF
    if field == 0:
        return 0
    if field >= 253:
        return d & 0x80000000
    return round_fp32(1 / value(d))


def max_fp32(m):
    if m == "nan":
        return QNAN
    if m == "+inf":
        return POS_INF
    if m == "-inf":
        return NEG_INF
    if m == 0:
        return 0
    return round_fp32(Fraction(m))


def rowend(parts, old_m, old_d, init):
    """Row statistics from four partials and the old statistics, as a dict."""
    row = merge(merge(parts[0], parts[1]), merge(parts[2], parts[3]))
    old = EMPTY if init else (old_max(old_m), old_d)
    m_new, d_new = merge(old, row)
    return {
        "m": m_new,
        "m_fp": max_fp32(m_new),
        "d": d_new,
        "alpha": alpha(old[0], m_new),
        "recip": recip(d_new),
        "invalid": int(is_nan(d_new)),
    }
