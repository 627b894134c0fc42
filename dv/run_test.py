#!/usr/bin/env python3
"""Test runner and regression summary."""

import argparse
import os
import resource
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

KINDS = ("cocotb", "sv", "pytest")
RESULT_KINDS = ("cocotb", "pytest")
CLOCK_TICKS = os.sysconf("SC_CLK_TCK")

# A run limit under this multiple of the run's CPU time is flagged
LIMIT_MARGIN = 4


def read_known(path):
    """Return {test: reason} from the known-issues list, or raise ValueError."""
    known = {}
    if not path or not Path(path).exists():
        return known
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 1)
        if len(parts) < 2:
            raise ValueError(f"{path}:{number}: '{parts[0]}' has no reason")
        known[parts[0]] = parts[1]
    return known


def session_cpu(session):
    """Return the CPU seconds of the processes of a session and their ids.

    Each process adds its own user and system time and that of the children
    it has reaped, so every process that started in the session counts once.
    """
    total, members = 0.0, []
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            text = (entry / "stat").read_text()
        except OSError:
            continue
        fields = text[text.rindex(")") + 2 :].split()
        if int(fields[3]) != session:
            continue
        members.append(int(entry.name))
        total += sum(int(value) for value in fields[11:15]) / CLOCK_TICKS
    return total, members


def run_script(script, log, timeout):
    """Run a shell script into a log; return its exit code, or None on time-out,
    and the CPU seconds of every process it started."""
    before = child_cpu()
    with open(log, "w") as out:
        process = subprocess.Popen(
            ["bash", str(script)],
            stdout=out,
            stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=timeout)
            return code, child_cpu() - before
        except subprocess.TimeoutExpired:
            pass

        # Sum the session's time before the kill. The simulator is a child of
        # the script's shell and dies with it unreaped, so its time never
        # reaches this process's children's usage.
        cpu, members = session_cpu(process.pid)
        os.killpg(process.pid, signal.SIGKILL)
        for member in members:
            try:
                os.kill(member, signal.SIGKILL)
            except ProcessLookupError:
                pass
        process.wait()
        return None, cpu


def child_cpu():
    """Return the user and system seconds of every child process that ended."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def notable_lines(log, limit=10):
    """Return the first distinct log lines that mention an error or a failure."""
    try:
        lines = Path(log).read_text(errors="replace").splitlines()
    except OSError:
        return []
    hits = []
    for line in lines:
        if ("error" in line.lower() or "fail" in line.lower()) and line not in hits:
            hits.append(line)
    return hits[:limit] if hits else lines[-limit:]


def read_results(path):
    """Return (ran, failed test names, skipped) from a cocotb results file."""
    root = ET.parse(path).getroot()
    ran, skipped, failed = 0, 0, []
    for case in root.iter("testcase"):
        if case.find("skipped") is not None:
            skipped += 1
            continue
        ran += 1
        if case.find("failure") is not None or case.find("error") is not None:
            failed.append(case.get("name"))
    return ran, failed, skipped


def check_fields(args):
    """Return a complaint about the test's registration, or None."""
    if args.kind not in KINDS:
        return f"{args.name}_KIND is '{args.kind}', not one of {', '.join(KINDS)}"
    if args.kind != "pytest" and not args.top:
        return f"{args.name}_TOP is not set"
    if args.kind == "cocotb" and not args.module:
        return f"{args.name}_MODULE is not set"
    if not args.files.split():
        return f"{args.name}_FILES is empty"
    missing = [name for name in args.files.split() if not Path(name).exists()]
    if missing:
        return f"{args.name}_FILES names missing files: {' '.join(missing)}"
    return None


class Cpu:
    """CPU seconds of a test's build and of its run."""

    def __init__(self):
        self.build = 0.0
        self.run = 0.0

    @property
    def total(self):
        return self.build + self.run


def limit_note(limit, cpu):
    """Describe a run limit against the run's CPU time, flagged when too tight."""
    if cpu <= 0:
        return f"limit {limit:g} s, no run"
    ratio = limit / cpu
    flag = f", under {LIMIT_MARGIN}x" if ratio < LIMIT_MARGIN else ""
    return f"limit {limit:g} s, {ratio:.1f}x the run's cpu {cpu:.1f} s{flag}"


def build(args, out, cpu):
    """Build one test; return (status, reason, log), with status None once built."""
    build_log = out / "build.log"
    complaint = check_fields(args)
    if complaint:
        return "ERROR", complaint, None
    for stale in ("results.xml", "sim.status", "sim.log"):
        (out / stale).unlink(missing_ok=True)
    for script in ("build.sh", "run.sh"):
        if not (out / script).read_text().strip():
            return "ERROR", f"no {script} for this kind and simulator", None

    # Keep the log of the build that make ran ahead
    if args.prebuilt:
        return None, "", None
    build_log.unlink(missing_ok=True)
    code, cpu.build = run_script(out / "build.sh", build_log, args.build_timeout)
    if code is None:
        return "TIMEOUT", f"build passed the {args.build_timeout:g} s limit after {cpu.build:.1f} s of cpu", build_log
    if code != 0:
        return "ERROR", f"build failed, see {build_log}", build_log
    return None, "", None


def simulate(args, out, cpu):
    """Build and run one test; return (status, reason, log)."""
    sim_log = out / "sim.log"

    # Build
    status, reason, log = build(args, out, cpu)
    if status:
        return status, reason, log

    # Run
    code, cpu.run = run_script(out / "run.sh", sim_log, args.timeout)
    if code is None:
        return "TIMEOUT", f"run passed the {args.timeout:g} s limit after {cpu.run:.1f} s of cpu", sim_log

    # Read the results file of a Python testbench
    ran, failed, skipped = 0, [], 0
    results = out / "results.xml"
    if args.kind in RESULT_KINDS and results.exists():
        try:
            ran, failed, skipped = read_results(results)
        except ET.ParseError as error:
            return "ERROR", f"unreadable results file: {error}", sim_log
    failures = f"{len(failed)} of {ran} failed: {' '.join(failed)}" if failed else ""
    if code != 0:
        detail = f"; {failures}" if failures else ""
        return "FAIL", f"exited with {code}{detail}, see {sim_log}", sim_log

    # Check the end of the run
    check = out / "check.sh"
    if check.exists() and check.read_text().strip():
        if subprocess.run(["bash", str(check)], check=False).returncode != 0:
            return "FAIL", f"testbench did not reach its end, see {sim_log}", sim_log

    # Judge by the results, since a failed cocotb test leaves the exit code at 0
    if args.kind in RESULT_KINDS:
        if not results.exists():
            return "ERROR", f"no results file, see {sim_log}", sim_log
        if failed:
            return "FAIL", failures, sim_log
        if ran == 0:
            return "ERROR", f"no test ran ({skipped} skipped)", sim_log
        return "PASS", f"{ran} tests" + (f", {skipped} skipped" if skipped else ""), None
    return "PASS", "testbench finished", None


def command_build(args):
    """Build a test's model ahead of its run, for the tests that share it."""
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    start, cpu = time.monotonic(), Cpu()
    print(f"BUILD {args.name}", flush=True)
    status, reason, log = build(args, out, cpu)
    seconds = time.monotonic() - start
    figures = f"{seconds:.1f} s, cpu {cpu.build:.1f} s, build limit {args.build_timeout:g} s"
    if status:
        if log:
            for line in notable_lines(log):
                print(f"      {args.name}: {line}")
        print(f"{status:<5} {args.name} build ({reason}, {figures})", flush=True)
        return 1
    print(f"BUILT {args.name} ({figures})", flush=True)
    return 0


def command_run(args):
    if args.build_only:
        return command_build(args)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "status").unlink(missing_ok=True)
    start, cpu = time.monotonic(), Cpu()
    print(f"RUN   {args.name}", flush=True)
    status, reason, log = simulate(args, out, cpu)
    seconds = time.monotonic() - start
    (out / "status").write_text(f"{status} {reason}\n")
    (out / "seconds").write_text(f"{seconds:.1f} {cpu.total:.1f} {cpu.run:.1f} {args.timeout:g}\n")
    figures = f"{seconds:.1f} s, cpu {cpu.total:.1f} s; {limit_note(args.timeout, cpu.run)}"

    try:
        known = read_known(args.known)
    except ValueError as error:
        print(f"ERROR {error}")
        known = {}
    if status == "PASS":
        note = "; listed as a known issue, remove it from the list" if args.name in known else ""
        print(f"PASS  {args.name} ({reason}, {figures}{note})", flush=True)
        return 0
    if log and args.name not in known:
        for line in notable_lines(log):
            print(f"      {args.name}: {line}")
    if args.name in known:
        print(f"KNOWN {args.name} ({status}: {reason}; known issue: {known[args.name]})", flush=True)
        return 0
    print(f"{status:<5} {args.name} ({reason}, {figures})", flush=True)
    return 0 if args.no_fail else 1


def read_limit(out):
    """Return (run limit, run cpu) from a test's seconds file, or None."""
    try:
        fields = (Path(out) / "seconds").read_text().split()
        return float(fields[3]), float(fields[2])
    except (OSError, IndexError, ValueError):
        return None


def command_summary(args):
    try:
        known = read_known(args.known)
    except ValueError as error:
        print(f"ERROR {error}")
        print("0 passed, 1 failed")
        return 1

    passed, failed, known_failed = 0, 0, 0
    tight = []
    print("Summary:")
    for name in args.tests:
        status_file = Path(args.out) / name / "status"
        if status_file.exists():
            status, _, reason = status_file.read_text().strip().partition(" ")
            limit = read_limit(Path(args.out) / name)
        else:
            status, reason, limit = "ERROR", "no result was written", None
        if limit is None:
            note = "no figures"
        else:
            note = limit_note(*limit)
            if limit[1] > 0 and limit[0] < LIMIT_MARGIN * limit[1]:
                tight.append(name)
        if status == "PASS":
            passed += 1
            print(f"  PASS  {name} ({note})")
        elif name in known:
            known_failed += 1
            print(f"  KNOWN {name} ({known[name]}; {note})")
        else:
            failed += 1
            print(f"  {status:<5} {name} ({reason}; {note})")

    # Flag list entries that name no registered test
    registered = set(args.registered.split()) if args.registered else set(args.tests)
    for name in sorted(set(known) - registered):
        failed += 1
        print(f"  ERROR {name} is in {args.known} but is not a registered test")

    if not args.tests:
        print("No test is registered.")
    if known_failed:
        print(f"{known_failed} known issues ran and failed as listed in {args.known}")
    if tight:
        print(f"{len(tight)} run limits under {LIMIT_MARGIN}x the run's cpu time: {' '.join(tight)}")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and args.tests else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    run = commands.add_parser("run", help="build and run one test from its scripts")
    run.add_argument("--out", required=True)
    run.add_argument("--name", required=True)
    run.add_argument("--kind", default="")
    run.add_argument("--top", default="")
    run.add_argument("--module", default="")
    run.add_argument("--files", default="")
    run.add_argument("--timeout", type=float, default=300, help="run limit in seconds")
    run.add_argument("--build-timeout", type=float, default=900, help="build limit in seconds")
    run.add_argument("--known", default="")
    run.add_argument("--no-fail", action="store_true", help="exit 0 whatever the result")
    run.add_argument("--build-only", action="store_true", help="build the test and write no result")
    run.add_argument("--prebuilt", action="store_true", help="skip the build, which make has run ahead")
    run.set_defaults(handler=command_run)

    summary = commands.add_parser("summary", help="summarize written results")
    summary.add_argument("--out", required=True)
    summary.add_argument("--known", default="")
    summary.add_argument("--registered", default="", help="every registered test, when only some ran")
    summary.add_argument("tests", nargs="*")
    summary.set_defaults(handler=command_summary)

    args = parser.parse_args()
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
