"""SOFTMAX results below 2^-126 against the absolute limit of 2^-149"""

import pytest

import softmax_targets as targets
from checks import softmax as check

LENGTHS = (17, 100, 255, 1000, 4096)


@pytest.mark.parametrize("pattern", ["descending", "ascending", "underflow"])
def test_outputs_below_the_normal_range(pattern):
    worst = 0.0
    failures = 0
    for length in LENGTHS:
        case = targets.measure_case(pattern, length, 1.0)
        worst = max(worst, case.output.absolute, case.rounded.absolute)
        failures += case.output.absolute_failures + case.rounded.absolute_failures
    print(f"{pattern}: worst absolute error below 2^-126 is {worst / check.SUBNORMAL_LIMIT:.3f} x 2^-149, {failures} results past the limit")
    assert failures == 0


def test_exact_powers_below_the_normal_range():
    worst = 0.0
    failures = 0
    for pattern in ("descending", "ascending", "underflow"):
        for length in LENGTHS:
            case = targets.measure_case(pattern, length, 1.0)
            worst = max(worst, case.power.absolute)
            failures += case.power.absolute_failures
    print(f"exact powers: worst absolute error below 2^-126 is {worst / check.SUBNORMAL_LIMIT:.3f} x 2^-149, {failures} past the limit")
    assert failures == 0
