"""Float64 checks of SOFTMAX results and of attention built on them"""

import math
from dataclasses import dataclass

import numpy as np

OUTPUT_LIMIT = 2.0**-16
POWER_LIMIT = 2.0**-20
NORMAL = 2.0**-126
LOG2E = 1.0 / math.log(2.0)


def reference(scores, scale, masked=None):
    """Float64 softmax of scale * x along each row; masked scores take no part.

    The product of two FP32 values is exact in float64, so the only errors
    are those of exp and of the sum.
    """
    logits = np.float64(np.float32(scale)) * np.asarray(scores, dtype=np.float32).astype(np.float64)
    if masked is not None:
        logits = np.where(masked, -np.inf, logits)
    top = logits.max(axis=-1, keepdims=True)
    weights = np.exp(logits - np.where(np.isfinite(top), top, 0.0))
    return weights / weights.sum(axis=-1, keepdims=True)


@dataclass
class Errors:
    """Worst errors of a set of results and how many break each limit.

    relative covers results whose exact value is at least 2^-126, absolute
    the results below it, whose limit is the relative limit times 2^-126.
    """

    relative: float
    relative_failures: int
    absolute: float
    absolute_failures: int
    checked: int

    @property
    def failures(self):
        return self.relative_failures + self.absolute_failures


def absolute_limit(limit):
    """Absolute limit below 2^-126 that goes with a relative limit."""
    return limit * NORMAL


def compare(result, want, limit, rounded=True):
    """Relative error where want >= 2^-126, absolute error of limit * 2^-126 below it."""
    got = np.asarray(result, dtype=np.float32 if rounded else np.float64).astype(np.float64).ravel()
    want = np.asarray(want, dtype=np.float64).ravel()
    large = np.abs(want) >= NORMAL
    relative = np.where(large, np.abs(got - want) / np.where(large, np.abs(want), 1.0), 0.0)
    absolute = np.where(large, 0.0, np.abs(got - want))
    return Errors(
        float(relative.max(initial=0.0)),
        int(np.sum(~(relative <= limit))),
        float(absolute.max(initial=0.0)),
        int(np.sum(~(absolute <= absolute_limit(limit)))),
        int(got.size),
    )


def check_output(result, scores, scale, masked=None):
    """Normalized SOFTMAX results against the float64 softmax, at the output limit."""
    return compare(result, reference(scores, scale, masked), OUTPUT_LIMIT)


def check_powers(result, fixed_scores, maxima, rounded=True):
    """Powers against float64 2^(Y / 2^24 - M), at the power limit.

    result holds FP32 results, or float64 powers with rounded False.
    fixed_scores holds the integers Y (Python ints or int64), maxima the M of
    each row.
    """
    fixed_scores = np.asarray(fixed_scores, dtype=object)
    maxima = np.asarray(maxima, dtype=np.float64)
    # Subtract in integers first so that float64 sees a small exponent
    shifted = fixed_scores - np.asarray([int(m) << 24 for m in maxima], dtype=object)[:, None]
    want = np.exp2(shifted.astype(np.float64) / 2.0**24)
    return compare(result, want, POWER_LIMIT, rounded)


def attention_reference(q, k, v, scale, masked=None):
    """Float64 attention softmax(scale * q k^T) v, its weights and its normalizers.

    The normalizer of a row is the sum of 2^(y - M) for the integer M =
    ceil(max y), with y = scale * s * log2(e).
    """
    scores = q @ k.T
    logits = np.float64(np.float32(scale)) * scores
    if masked is not None:
        logits = np.where(masked, -np.inf, logits)
    top = logits.max(axis=-1, keepdims=True)
    weights = np.exp(logits - top)
    weights /= weights.sum(axis=-1, keepdims=True)
    y = logits * LOG2E
    ceiling = np.ceil(y.max(axis=-1, keepdims=True))
    normalizer = np.exp2(y - ceiling).sum(axis=-1)
    return weights @ v, weights, normalizer


def attention_bound(weights, normalizer, v, scale, score_bound, masked=None):
    """Bound of every element of O from the Accuracy section of the softmax.

    score_bound is the bound of the score GEMM, one value per query row (the
    largest over the row's keys).
    """
    magnitude = np.abs(v)
    visible = np.ones(weights.shape, dtype=bool) if masked is None else ~masked
    weighted = weights @ magnitude
    unweighted = visible.astype(np.float64) @ magnitude
    factor = 2.0**-14 + 2.0 * abs(np.float64(np.float32(scale)) * LOG2E) * math.log(2.0) * np.asarray(score_bound)
    return 2.0**-3 * weighted + (2.0**-18 / normalizer)[:, None] * unweighted + factor[:, None] * weighted
