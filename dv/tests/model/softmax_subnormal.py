"""SOFTMAX results below 2^-126 against their absolute limits, 2^-142 and 2^-146"""

import pytest

import softmax_targets as targets
from checks import softmax as check

LENGTHS = (17, 100, 255, 1000, 4096)


@pytest.mark.parametrize("pattern", ["descending", "ascending", "underflow"])
def test_outputs_below_the_normal_range(pattern):
    output_limit = check.absolute_limit(check.OUTPUT_LIMIT)
    power_limit = check.absolute_limit(check.POWER_LIMIT)
    worst = 0.0
    share = 0.0
    failures = 0
    for length in LENGTHS:
        case = targets.measure_case(pattern, length, 1.0)
        worst = max(worst, case.output.absolute, case.rounded.absolute)
        share = max(share, case.output.absolute / output_limit, case.rounded.absolute / power_limit)
        failures += case.output.absolute_failures + case.rounded.absolute_failures
    print(f"{pattern}: worst absolute error below 2^-126 is {worst / 2.0**-149:.3f} x 2^-149, "
          f"at most {share:.4f} of its limit (2^-142 normalized, 2^-146 rounded powers), {failures} results past the limit")
    assert failures == 0


def test_exact_powers_below_the_normal_range():
    worst = 0.0
    failures = 0
    for pattern in ("descending", "ascending", "underflow"):
        for length in LENGTHS:
            case = targets.measure_case(pattern, length, 1.0)
            worst = max(worst, case.power.absolute)
            failures += case.power.absolute_failures
    limit = check.absolute_limit(check.POWER_LIMIT)
    print(f"exact powers: worst absolute error below 2^-126 is {worst / 2.0**-149:.3f} x 2^-149 "
          f"({worst / limit:.4f} of the 2^-146 limit), {failures} past the limit")
    assert failures == 0
