#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of the tree and run its test there."""

import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "enabled"]
WORK = Path("build/mutants")
SKIPPED = shutil.ignore_patterns("build", ".git", "__pycache__", "*.pyc")


def read_known(path):
    known = set()
    if path and Path(path).exists():
        for line in Path(path).read_text().splitlines():
            text = line.strip()
            if text and not text.startswith("#"):
                known.add(text.split()[0])
    return known


def copy_tree(target):
    """Copy the working tree, less build output and history, to target."""
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    for entry in Path(".").iterdir():
        if entry.name in ("build", ".git"):
            continue
        if entry.is_dir():
            shutil.copytree(entry, target / entry.name, ignore=SKIPPED, symlinks=True)
        else:
            shutil.copy2(entry, target / entry.name)


def apply(row, root):
    """Replace the row's line in the copy; return a complaint or None."""
    path = root / row["file"]
    if not path.exists():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if not (1 <= number <= len(lines) and lines[number - 1].strip() == row["old"]):
        # Follow the line if it moved, as long as it is still unique
        matches = [index for index, line in enumerate(lines, 1) if line.strip() == row["old"]]
        if len(matches) != 1:
            return f"line {number} of {row['file']} no longer reads as the table's old text"
        number = matches[0]
    line = lines[number - 1]
    indent = line[: len(line) - len(line.lstrip())]
    ending = line[len(line.rstrip("\r\n")) :]
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return None


def run_test(root, test, timeout):
    """Run one registered test in a copy; return (status, reason)."""
    env = {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    log = root / "make.log"
    with log.open("w") as out:
        process = subprocess.Popen(
            ["make", "-C", str(root), "--no-print-directory", f"test-{test}"],
            stdout=out,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            env=env,
            start_new_session=True,
        )
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "TIMEOUT", f"no result within {timeout} s"
    status_file = root / "build" / "test" / test / "status"
    if not status_file.exists():
        return "ERROR", f"the test wrote no result, see {log}"
    status, _, reason = status_file.read_text().strip().partition(" ")
    return status, reason


def mutate(row, timeout):
    """Run one mutant; return (row, outcome, reason)."""
    root = WORK / row["id"]
    copy_tree(root)
    complaint = apply(row, root)
    if complaint:
        return row, "SURVIVED", f"not applied: {complaint}"
    status, reason = run_test(root, row["test"], timeout)
    if status == "FAIL":
        return row, "KILLED", reason
    if status == "PASS":
        return row, "SURVIVED", f"{row['test']} passed"
    return row, "SURVIVED", f"not a kill: {status} {reason}"


def baseline(tests, jobs, timeout, earlier):
    """Return {test: (status, reason)} of each named test without a mutant.

    A result of the same tree's test run in the folder earlier is taken as it
    is, and every other test runs on an unmutated copy.
    """
    results = {}
    if earlier:
        for test in tests:
            status_file = Path(earlier) / test / "status"
            if status_file.is_file():
                status, _, reason = status_file.read_text().strip().partition(" ")
                results[test] = (status, f"{reason} (from {earlier})")
    missing = [test for test in tests if test not in results]
    if not missing:
        return results
    root = WORK / "baseline"
    copy_tree(root)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_test, root, test, timeout): test for test in missing}
        for future in as_completed(futures):
            results[futures[future]] = future.result()
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one run in seconds")
    parser.add_argument("--only", nargs="*", help="run these mutant ids only")
    parser.add_argument("--baseline-from", default="",
                        help="test folder of a run of this tree, whose results stand for the baseline runs")
    args = parser.parse_args()

    with open(args.table, newline="") as handle:
        reader = csv.DictReader(handle)
        if reader.fieldnames != COLUMNS:
            print(f"mutants: {args.table} has columns {reader.fieldnames}, expected {COLUMNS}")
            return 1
        rows = list(reader)
    enabled = [row for row in rows if row["enabled"].strip().lower() == "yes"]
    if args.only:
        enabled = [row for row in enabled if row["id"] in args.only]
    print(f"mutants: {len(rows)} rows in {args.table}, {len(enabled)} enabled")
    if not enabled:
        print("mutants: no enabled row, so no mutant was run")
        print("0 killed, 0 survived")
        return 0

    # Refuse rows that cannot be judged
    known = read_known(args.known)
    outcomes = []
    runnable = []
    for row in enabled:
        if not row["test"]:
            outcomes.append((row, "SURVIVED", "no test named"))
        elif row["test"] in known:
            outcomes.append((row, "SURVIVED", f"{row['test']} is a known issue"))
        else:
            runnable.append(row)

    # Check that each test passes without a mutant
    tests = sorted({row["test"] for row in runnable})
    print(f"mutants: baseline runs of {len(tests)} tests")
    clean = baseline(tests, args.jobs, args.timeout, args.baseline_from)
    for test in tests:
        status, reason = clean[test]
        print(f"mutants: baseline {test}: {status} {reason}")
    for row in [row for row in runnable if clean[row["test"]][0] != "PASS"]:
        outcomes.append((row, "SURVIVED", f"{row['test']} fails without the mutant"))
    runnable = [row for row in runnable if clean[row["test"]][0] == "PASS"]

    # Run the mutants
    for row, outcome, reason in outcomes:
        print(f"{outcome:<8} {row['id']} {row['file']}:{row['line']} ({reason})", flush=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(mutate, row, args.timeout) for row in runnable]
        for future in as_completed(futures):
            row, outcome, reason = future.result()
            outcomes.append((row, outcome, reason))
            print(f"{outcome:<8} {row['id']} {row['file']}:{row['line']} by {row['test']} ({reason})", flush=True)

    killed = sum(1 for _, outcome, _ in outcomes if outcome == "KILLED")
    survived = len(outcomes) - killed
    print(f"{killed} killed, {survived} survived")
    return 0 if survived == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
