#!/usr/bin/env python3
"""Apply each enabled mutant to a copy of the tree and run its test there."""

import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

# Judge listed tests with the test runner's own reading of the known-issues list
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
from run_test import read_known

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "enabled"]
SKIPPED = shutil.ignore_patterns("build", ".git", "__pycache__", "*.pyc")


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


def make_env():
    """Return the environment of a make run of its own, outside the caller's job server."""
    return {key: value for key, value in os.environ.items() if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}


def lookups():
    """Return make settings of the values that the make of each copy would look up again."""
    result = subprocess.run(
        ["make", "-s", "--no-print-directory", "mutants-lookups"],
        capture_output=True,
        text=True,
        stdin=subprocess.DEVNULL,
        env=make_env(),
        check=False,
    )
    if result.returncode != 0:
        print("mutants: no looked-up values, so every copy looks them up itself")
        return []
    return [line for line in result.stdout.splitlines() if "=" in line]


def run_test(root, test, timeout, settings=(), first_failure=False):
    """Run one registered test in a copy; return (status, reason, CPU seconds)."""
    env = make_env()
    settings = list(settings)

    # End the run at its first failed case or simulator error, which decides it
    if first_failure:
        env["COCOTB_MAX_FAILURES"] = "1"
        settings.append("SIM_FIRST_ERROR=1")

    log = root / "make.log"
    with log.open("w") as out:
        process = subprocess.Popen(
            ["make", "-C", str(root), "--no-print-directory", *settings, f"test-{test}"],
            stdout=out,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            env=env,
            start_new_session=True,
        )

        # Reap make here for its own usage, which holds every process it waited for
        deadline = time.monotonic() + timeout
        while True:
            pid, wait_status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(wait_status)
                break
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, wait_status, usage = os.wait4(process.pid, 0)
                process.returncode = os.waitstatus_to_exitcode(wait_status)
                return "TIMEOUT", f"no result within {timeout} s", usage.ru_utime + usage.ru_stime
            time.sleep(0.2)
    cpu = usage.ru_utime + usage.ru_stime
    status_file = root / "build" / "test" / test / "status"
    if not status_file.exists():
        return "ERROR", f"the test wrote no result, see {log}", cpu
    status, _, reason = status_file.read_text().strip().partition(" ")
    return status, reason, cpu


def failed_cases(root, test):
    """Return the failed cases of a cocotb run and those left unrun after its first failure."""
    results = root / "build" / "test" / test / "results.xml"
    failed, stopped = [], []
    if not results.exists():
        return failed, stopped
    try:
        cases = list(ET.parse(results).getroot().iter("testcase"))
    except ET.ParseError:
        return failed, stopped
    for case in cases:
        messages = [(failure.get("message") or "") + (failure.text or "") for failure in case.findall("failure")]
        if any("RegressionTerminated" in text or "Regression stopped" in text for text in messages):
            stopped.append(case.get("name"))
        elif messages or case.find("error") is not None:
            failed.append(case.get("name"))
    return failed, stopped


def mutate(row, timeout, work, settings, listed):
    """Run one mutant; return (row, outcome, reason).

    A listed test runs to its end, because the runner judges every failure it
    shows against its known issue, and a run stopped at its first failure
    would show a failure that no line allows.
    """
    root = work / row["id"]
    copy_tree(root)
    complaint = apply(row, root)
    if complaint:
        return row, "SURVIVED", f"not applied: {complaint}"
    status, reason, cpu = run_test(root, row["test"], timeout, settings, first_failure=not listed)
    reason += f"; cpu {cpu:.1f} s"
    if status == "KNOWN":
        return row, "SURVIVED", f"{row['test']} failed only as its known issue allows; {reason}"
    if status == "FAIL":
        failed, stopped = failed_cases(root, row["test"])
        if stopped:
            exit_note = reason.split(";")[0] + "; " if reason.startswith("exited with") else ""
            reason = f"{exit_note}failed: {' '.join(failed)}, then {len(stopped)} cases not run; cpu {cpu:.1f} s"
        return row, "KILLED", reason
    if status == "PASS":
        return row, "SURVIVED", f"{row['test']} passed; cpu {cpu:.1f} s"
    return row, "SURVIVED", f"not a kill: {status} {reason}"


def baseline(tests, jobs, timeout, earlier, work, settings):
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
    root = work / "baseline"
    copy_tree(root)
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_test, root, test, timeout, settings): test for test in missing}
        for future in as_completed(futures):
            status, reason, cpu = future.result()
            results[futures[future]] = (status, f"{reason}; cpu {cpu:.1f} s")
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one run in seconds")
    parser.add_argument("--only", nargs="*", help="run these mutant ids only")
    parser.add_argument("--work", default="build/mutants", help="folder of the copies")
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
    try:
        known = read_known(args.known)
    except ValueError as error:
        print(f"mutants: {error}")
        return 1
    outcomes = []
    runnable = []
    for row in enabled:
        if not row["test"]:
            outcomes.append((row, "SURVIVED", "no test named"))
        else:
            runnable.append(row)

    # Check that each test passes without a mutant
    work = Path(args.work)
    settings = lookups()
    tests = sorted({row["test"] for row in runnable})
    print(f"mutants: baseline runs of {len(tests)} tests")
    clean = baseline(tests, args.jobs, args.timeout, args.baseline_from, work, settings)
    for test in tests:
        status, reason = clean[test]
        print(f"mutants: baseline {test}: {status} {reason}")
    # A listed test's unmutated run must fail only as its line allows, or pass
    usable = ("PASS", "KNOWN")
    for row in [row for row in runnable if clean[row["test"]][0] not in usable]:
        outcomes.append((row, "SURVIVED", f"{row['test']} fails without the mutant"))
    runnable = [row for row in runnable if clean[row["test"]][0] in usable]

    # Run the mutants
    for row, outcome, reason in outcomes:
        print(f"{outcome:<8} {row['id']} {row['file']}:{row['line']} ({reason})", flush=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(mutate, row, args.timeout, work, settings, row["test"] in known) for row in runnable]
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
