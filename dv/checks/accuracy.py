"""Float64 accuracy bound of FP32 dot-product results"""

import math

import numpy as np

UNIT_ROUNDOFF = 2.0**-24
SMALLEST_SUBNORMAL = 2.0**-149

# Significand widths of the Numerics section, by format code
SIGNIFICAND_BITS = {0: 8, 1: 3, 2: 4, 3: 3, 4: 4, 5: 2, 6: 8}


def gamma(k):
    return k * UNIT_ROUNDOFF / (1 - k * UNIT_ROUNDOFF)


def pair_terms(fmt_a, fmt_b, depthwise=False, sparse=False):
    """(block size, F, truncatable products per block) of a format pair.

    A sparse block of an MX floating-point pair has 16 stored products, so
    at most 15 are truncated.
    """
    frac = 22 - SIGNIFICAND_BITS[fmt_a] - SIGNIFICAND_BITS[fmt_b]
    if depthwise:
        return 1, frac, 0
    if fmt_a == 6:
        return 4, frac, 3
    if fmt_a == 0:
        return 32, frac, 0
    return 32, frac, 15 if sparse else 31


def exact_sums(products, init):
    """c + sum of products per row, correctly rounded to float64 (math.fsum)."""
    return np.array([math.fsum([float(c)] + list(row)) for c, row in zip(init, products)])


def bounds(fmt_a, fmt_b, a_values, b_values, init=None, depthwise=False, sparse=False):
    """Error bound of every output and its float64 reference D.

    a_values and b_values are the dequantized elements (scales applied), shape
    (P, K) with K padded to whole blocks and zeros past the real K. init is
    the initial value c of each output (None for acc=zero).
    """
    a_values = np.asarray(a_values, dtype=np.float64)
    b_values = np.asarray(b_values, dtype=np.float64)
    rows, k = a_values.shape
    size, frac, truncatable = pair_terms(fmt_a, fmt_b, depthwise, sparse)
    init = np.zeros(rows) if init is None else np.asarray(init, dtype=np.float64)
    products = a_values * b_values
    blocks = k // size
    per_block = np.abs(products).reshape(rows, blocks, size)
    truncation = (truncatable * 2.0**-frac * per_block.max(axis=-1)).sum(axis=-1)
    rounding = gamma(-(-blocks // 2) + 1) * (np.abs(init) + np.abs(products).sum(axis=-1))
    subnormal = (blocks + 1) * SMALLEST_SUBNORMAL
    return truncation + rounding + subnormal, exact_sums(products, init)


def check(fmt_a, fmt_b, result, a_values, b_values, init=None, depthwise=False, sparse=False):
    """Outputs that break the bound, as a list of (row, error, bound).

    Outputs whose inputs hold Inf or NaN, or whose result is not finite, are
    outside the bound's scope and skipped; the count of checked outputs is
    returned with the list.
    """
    result = np.asarray(result, dtype=np.float32).astype(np.float64)
    a_values = np.asarray(a_values, dtype=np.float64)
    b_values = np.asarray(b_values, dtype=np.float64)
    finite_inputs = np.isfinite(a_values).all(axis=-1) & np.isfinite(b_values).all(axis=-1)
    if init is not None:
        finite_inputs &= np.isfinite(np.asarray(init, dtype=np.float64))
    scope = finite_inputs & np.isfinite(result)
    safe_a = np.where(scope[:, None], a_values, 0.0)
    safe_b = np.where(scope[:, None], b_values, 0.0)
    safe_init = None if init is None else np.where(scope, init, 0.0)
    bound, reference = bounds(fmt_a, fmt_b, safe_a, safe_b, safe_init, depthwise, sparse)
    error = np.abs(result - reference)
    bad = scope & ~(error <= bound)
    failures = [(int(row), float(error[row]), float(bound[row])) for row in np.nonzero(bad)[0]]
    return failures, int(scope.sum())
