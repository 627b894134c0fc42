"""Softmax element arithmetic, written from the Statistics arithmetic section of the softmax
specification: scale constant, fixed-point scores, powers of two, chunk pairs and outputs.

Integers and fractions carry every exact step. NumPy's float64 to float32 conversion does
the final roundings, on float64 values that hold the exact result.
"""

import math
import re
from dataclasses import dataclass
from fractions import Fraction
from pathlib import Path

import numpy as np

LOG2E_Q31 = 0xB8AA3B29
Y_LIMIT = (1 << 47) - 1
FRAC_BITS = 24
QNAN = 0x7FC00000

FINITE, NEG_INF, POS_INF, NAN = 0, 1, 2, 3
CLASS_NAMES = {FINITE: "finite", NEG_INF: "-Inf", POS_INF: "+Inf", NAN: "NaN"}

SPEC = Path(__file__).resolve().parents[3] / "doc" / "softmax.rst"


def load_table(path=SPEC):
    """The C0, C1, C2 rows of the specification's power-of-two table."""
    text = path.read_text()
    start = text.index("Power-of-two table")
    rows = {}
    for line in text[start:].splitlines():
        match = re.match(r"^(\d+)\s+(\d+)\s+(\d+)\s+(\d+)\s*$", line)
        if match:
            seg, c0, c1, c2 = (int(v) for v in match.groups())
            rows[seg] = (c0, c1, c2)
    if sorted(rows) != list(range(64)):
        raise ValueError(f"expected 64 table rows in {path}, found {len(rows)}")
    return [rows[seg] for seg in range(64)]


TABLE = load_table()


def f32_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def bits_value(bits):
    """Exact value of a finite FP32 word as a Fraction."""
    sign = -1 if bits >> 31 else 1
    exp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    if exp == 0xFF:
        raise ValueError("not finite")
    if exp == 0:
        return sign * Fraction(frac, 1 << 149)
    return sign * Fraction((1 << 23) | frac) * Fraction(2) ** (exp - 150)


def round_f32(sign, mant, exp2):
    """RNE(mant * 2^exp2) as an FP32 word, with subnormals and overflow to infinity."""
    if mant == 0 or exp2 < -1000:
        return sign << 31
    assert mant < 1 << 53
    exact = math.ldexp(float(mant), exp2)
    with np.errstate(over="ignore"):
        word = f32_bits(np.float32(exact))
    return word | (sign << 31)


@dataclass
class Const:
    zero: bool
    sign: int
    sig: int = 0
    exp: int = 0

    def value(self):
        if self.zero:
            return Fraction(0)
        return (-1 if self.sign else 1) * Fraction(self.sig) * Fraction(2) ** self.exp


def make_const(scale_bits):
    """c = scale * log2(e): S * L rounded to 32 significant bits, ties to even."""
    sign = scale_bits >> 31
    exp = (scale_bits >> 23) & 0xFF
    frac = scale_bits & 0x7FFFFF
    if (scale_bits & 0x7FFFFFFF) == 0:
        return Const(True, sign)
    sig = ((1 << 23) | frac) if exp else frac
    product = sig * LOG2E_Q31
    drop = product.bit_length() - 32
    assert drop >= 0
    kept, rest = divmod(product, 1 << drop)
    half = (1 << (drop - 1)) if drop else 0
    if drop and (rest > half or (rest == half and kept & 1)):
        kept += 1
    if kept >> 32:
        kept >>= 1
        drop += 1
    # scale = sig * 2^(max(exp, 1) - 150), L = LOG2E_Q31 * 2^-31
    return Const(False, sign, kept, drop + max(exp, 1) - 150 - 31)


@dataclass
class Score:
    cls: int
    y: int = 0


def make_score(x_bits, masked, const):
    """Class and Y of one score: |Y| = floor(|x * c| * 2^24 + 1/2), limited to 2^47 - 1."""
    if masked:
        return Score(NEG_INF)
    exp = (x_bits >> 23) & 0xFF
    if exp == 0xFF:
        if x_bits & 0x7FFFFF:
            return Score(NAN)
        return Score(NEG_INF if x_bits >> 31 else POS_INF)
    product = bits_value(x_bits) * const.value()
    magnitude = math.floor(abs(product) * (1 << FRAC_BITS) + Fraction(1, 2))
    magnitude = min(magnitude, Y_LIMIT)
    return Score(FINITE, -magnitude if product < 0 else magnitude)


def ceil_div(value, divisor):
    return -((-value) // divisor)


def pow2(t):
    """P and n of 2^(T / 2^24) for T <= 0."""
    assert t <= 0
    n = t >> FRAC_BITS
    u = t & ((1 << FRAC_BITS) - 1)
    seg = u >> 18
    h = u & ((1 << 18) - 1)
    c0, c1, c2 = TABLE[seg]
    p1 = c1 + ((c2 * h) >> 24)
    p0 = c0 + ((p1 * h) >> 24)
    return p0 >> 7, n


def term(p, n):
    shift = n + 17
    return p << shift if shift >= 0 else p >> -shift


@dataclass
class Pair:
    cls: int
    value: int
    d: int


def chunk_pair(scores):
    """(Mc, dc) of a chunk of 16 scores."""
    classes = [s.cls for s in scores]
    if NAN in classes:
        return Pair(NAN, 0, QNAN)
    if POS_INF in classes:
        return Pair(POS_INF, 0, QNAN)
    finite = [s.y for s in scores if s.cls == FINITE]
    if not finite:
        return Pair(NEG_INF, 0, 0)
    mc = ceil_div(max(finite), 1 << FRAC_BITS)
    total = 0
    for y in finite:
        total += term(*pow2(y - mc * (1 << FRAC_BITS)))
    assert total < 1 << 45
    return Pair(FINITE, mc, f32_bits(np.float32(float(total) * 2.0**-40)))


def chunk_tie(scores):
    """True when dc is rounded from exactly half way between two FP32 values."""
    pair = chunk_pair(scores)
    if pair.cls != FINITE:
        return False
    total = 0
    for s in scores:
        if s.cls == FINITE:
            total += term(*pow2(s.y - pair.value * (1 << FRAC_BITS)))
    drop = total.bit_length() - 24
    return drop > 0 and total % (1 << drop) == 1 << (drop - 1)


def recip_parts(bits):
    """Sign, 24-bit significand R and e with recip = R * 2^(e - 23)."""
    exp = (bits >> 23) & 0xFF
    frac = bits & 0x7FFFFF
    if exp == 0:
        return bits >> 31, frac, -126
    return bits >> 31, (1 << 23) | frac, exp - 127


def output(score, row_max_cls, row_max, recip_bits, norm, row_nan):
    """FP32 result of one score in the output pass."""
    if row_nan:
        return QNAN
    if row_max_cls == NEG_INF:
        return 0
    if score.cls == NEG_INF:
        return 0
    assert score.cls == FINITE and row_max_cls == FINITE
    p, n = pow2(score.y - row_max * (1 << FRAC_BITS))
    if not norm:
        return round_f32(0, p, n - 23)
    sign, r, e = recip_parts(recip_bits)
    return round_f32(sign, p * r, n - 23 + e - 23)


def output_tie(score, row_max, recip_bits, norm):
    """True when the output is rounded from exactly half way."""
    p, n = pow2(score.y - row_max * (1 << FRAC_BITS))
    if norm:
        _, r, e = recip_parts(recip_bits)
        mant, exp2 = p * r, n - 46 + e
    else:
        mant, exp2 = p, n - 23
    if mant == 0:
        return False
    # Units of the last place: 2^-149 for subnormals, else 24 significant bits
    top = mant.bit_length() - 1 + exp2
    ulp = max(top - 23, -149)
    drop = ulp - exp2
    return drop > 0 and mant % (1 << drop) == 1 << (drop - 1)
