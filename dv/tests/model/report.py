"""Print the measured accuracy targets as tables"""

import math
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[1])]

import softmax_targets  # noqa: E402
import targets  # noqa: E402
from checks import gelu as gelu_check  # noqa: E402
from checks import softmax as softmax_check  # noqa: E402


def main():
    print("Measuring targets 1 and 2 (27 format pairs, K 32 to 4096, two distributions)", file=sys.stderr, flush=True)
    rows = targets.measure_all(progress=lambda pair, _: print(f"  {targets.pair_name(pair)} done", file=sys.stderr, flush=True))

    print("Target 2: RMS error added by the datapath against RMS quantization error")
    print()
    print(f"{'Format pair':<16} {'Worst ratio':>11} {'At K':>6}  {'Inputs':<10} {'Bound failures':>14}  Result")
    failed = 0
    for pair in targets.PAIRS:
        mine = [row for row in rows if row.pair == pair]
        worst = max(mine, key=lambda row: row.ratio)
        bound_failures = sum(row.bound_failures for row in mine)
        ok = all(row.passed for row in mine) and bound_failures == 0
        failed += not ok
        print(f"{targets.pair_name(pair):<16} {worst.ratio:>11.2e} {worst.k:>6}  {worst.distribution:<10} {bound_failures:>14}  {'pass' if ok else 'FAIL'}")
    outputs = sum(row.outputs for row in rows)
    print()
    print(f"Target 1: {outputs} outputs checked against the error bound, {sum(row.bound_failures for row in rows)} outside it")
    print("Target 2 passes when the ratio is at most 0.25.")

    error = targets.gelu_error()
    print(f"Target 3: GELU max error on [-8, 8] is {error:.3g} (limit {gelu_check.LIMIT:.3g}), {'pass' if error <= gelu_check.LIMIT else 'FAIL'}")
    failed += error > gelu_check.LIMIT
    failed += softmax_report()
    return 1 if failed else 0


def log2_text(value):
    return f"2^{math.log2(value):.2f}" if value > 0 else "0"


def softmax_report():
    """Print the SOFTMAX limits against float64; returns the number of failed rows."""
    print("Measuring SOFTMAX rows of 1 to 4096 scores and tiled attention", file=sys.stderr, flush=True)
    cases = softmax_targets.measure_rows(progress=lambda pattern, scale: print(f"  {pattern} at scale {scale:.4g} done", file=sys.stderr, flush=True))
    print()
    print("SOFTMAX against float64: worst relative error at or above 2^-126, worst absolute error below it")
    print()
    print(f"{'Quantity':<34} {'Results':>9} {'Relative':>10} {'Limit':>8} {'Absolute':>12} {'Limit':>9}  Result")
    failed = 0
    for name, pick, limit in (
        ("Normalized output (init, norm)", lambda case: case.output, softmax_check.OUTPUT_LIMIT),
        ("Power P * 2^(n - 23), exact", lambda case: case.power, softmax_check.POWER_LIMIT),
        ("Power rounded to FP32 (no norm)", lambda case: case.rounded, softmax_check.POWER_LIMIT),
    ):
        errors = [pick(case) for case in cases]
        relative = max(error.relative for error in errors)
        absolute = max(error.absolute for error in errors)
        bad_relative = sum(error.relative_failures for error in errors)
        bad_absolute = sum(error.absolute_failures for error in errors)
        checked = sum(error.checked for error in errors)
        ok = bad_relative == 0 and bad_absolute == 0
        failed += not ok
        verdict = "pass" if ok else f"FAIL ({bad_relative} relative, {bad_absolute} absolute)"
        print(f"{name:<34} {checked:>9} {log2_text(relative):>10} {log2_text(limit):>8} {log2_text(absolute):>12} "
              f"{log2_text(softmax_check.absolute_limit(limit)):>9}  {verdict}")
    mismatches = sum(case.max_mismatches for case in cases)
    print(f"Row maxima that differ from ceil(max Y / 2^24): {mismatches}")
    failed += mismatches > 0
    print("Below 2^-126 the limit is the relative limit times 2^-126. Patterns: " + ", ".join(softmax_targets.PATTERNS) + "; scales 1 and 1/sqrt(128).")

    print()
    print("Tiled attention (64 queries, 64-key tiles, dk 128, dv 64, MXFP8 E4M3 operands and P) against float64")
    print()
    print(f"{'Job':<34} {'Outputs':>9} {'Worst error/bound':>18}  Result")
    for causal in (False, True):
        outcome = softmax_targets.attention(causal=causal, q0=128 if causal else 0)
        ok = outcome.failures == 0
        failed += not ok
        name = "causal, q0 128, 192 keys" if causal else "256 keys"
        print(f"{name:<34} {outcome.outputs:>9} {outcome.worst_ratio:>18.3f}  {'pass' if ok else 'FAIL'}")
    return failed


if __name__ == "__main__":
    sys.exit(main())
