#!/usr/bin/env python3
"""Test runner and regression summary."""

import argparse
import os
import re
import resource
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ET
from pathlib import Path

KINDS = ("cocotb", "sv", "pytest")
RESULT_KINDS = ("cocotb", "pytest")
KINDS_SIMULATED = ("cocotb", "sv")
CLOCK_TICKS = os.sysconf("SC_CLK_TCK")

# A run limit under this multiple of the run's CPU time is flagged
LIMIT_MARGIN = 4


class KnownIssue:
    """A listed test: the failure messages it may show, and the reason."""

    def __init__(self, pattern, reason):
        self.pattern = re.compile(pattern)
        self.reason = reason

    def allows(self, failure):
        """A failure is allowed when its message matches the pattern from its start
        and it does not come from a bound checker."""
        where, message = failure
        return "/dv/bind/" not in f"/{where}" and self.pattern.match(message) is not None


def read_known(path):
    """Return {test: KnownIssue} from the known-issues list, or raise ValueError."""
    known = {}
    if not path or not Path(path).exists():
        return known
    form = re.compile(r'^(\S+)\s+"([^"]+)"\s+(\S.*)$')
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = form.match(text)
        if not match:
            raise ValueError(f"{path}:{number}: expected a test name, its allowed failure in double quotes and a reason")
        name, pattern, reason = match.groups()
        if name in known:
            raise ValueError(f"{path}:{number}: {name} is listed twice")
        try:
            known[name] = KnownIssue(pattern, reason)
        except re.error as error:
            raise ValueError(f"{path}:{number}: the pattern of {name} is not a regular expression: {error}") from None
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
    """Return (ran, failed cases as (name, message), skipped) from a results file."""
    root = ET.parse(path).getroot()
    ran, skipped, failed = 0, 0, []
    for case in root.iter("testcase"):
        if case.find("skipped") is not None:
            skipped += 1
            continue
        ran += 1
        for element in case.findall("failure") + case.findall("error"):
            message = element.get("message") or (element.text or "").strip()
            failed.append((case.get("name"), message))
    return ran, failed, skipped


def simulator_failures(log, pattern):
    """Return the error lines of a simulator log as (file:line, message).

    The pattern comes from the simulator's command lines and has the groups
    file, line and message.
    """
    failures = []
    try:
        lines = Path(log).read_text(errors="replace").splitlines()
    except OSError:
        return failures
    for line in lines:
        match = pattern.match(line)
        if match:
            where = f"{match['file']}:{match['line']}" if match["file"] else ""
            failures.append((where, match["message"]))
    return failures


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


class Outcome:
    """A test's status and reason, and what the run showed for a known-issue judgement."""

    def __init__(self, status, reason, log=None, ended=False, failures=()):
        self.status = status
        self.reason = reason
        self.log = log
        self.ended = ended
        self.failures = list(failures)


def simulate(args, out, cpu):
    """Build and run one test; return its Outcome."""
    sim_log = out / "sim.log"

    # Build
    status, reason, log = build(args, out, cpu)
    if status:
        return Outcome(status, reason, log)

    # Run
    code, cpu.run = run_script(out / "run.sh", sim_log, args.timeout)
    if code is None:
        return Outcome("TIMEOUT", f"run passed the {args.timeout:g} s limit after {cpu.run:.1f} s of cpu", sim_log)

    # Read the results file of a Python testbench
    ran, failed, skipped = 0, [], 0
    results = out / "results.xml"
    if args.kind in RESULT_KINDS and results.exists():
        try:
            ran, failed, skipped = read_results(results)
        except ET.ParseError as error:
            return Outcome("ERROR", f"unreadable results file: {error}", sim_log)
    failed_names = list(dict.fromkeys(name for name, _ in failed))
    failures = f"{len(failed_names)} of {ran} failed: {' '.join(failed_names)}" if failed else ""

    # Collect every failure the run shows. An exit code that no simulator
    # error explains is a failure of its own, which no known issue allows.
    shown = list(failed)
    if args.kind in KINDS_SIMULATED:
        try:
            shown += simulator_failures(sim_log, re.compile(args.error_lines)) if args.error_lines else \
                [("", "no error line pattern for this simulator, so its log cannot be judged")]
        except re.error as error:
            shown.append(("", f"the error line pattern is not a regular expression: {error}"))
    if code != 0 and len(shown) == len(failed) and args.kind in KINDS_SIMULATED:
        shown.append(("", f"exited with {code} and no error line"))

    # Check the end of the run
    if args.kind in RESULT_KINDS:
        ended = results.exists() and ran > 0
    else:
        check = out / "check.sh"
        ended = check.exists() and bool(check.read_text().strip()) and \
            subprocess.run(["bash", str(check)], check=False).returncode == 0

    def outcome(status, text):
        return Outcome(status, text, sim_log if status != "PASS" else None, ended, shown)

    if code != 0:
        detail = f"; {failures}" if failures else ""
        return outcome("FAIL", f"exited with {code}{detail}, see {sim_log}")
    if not ended and args.kind not in RESULT_KINDS:
        return outcome("FAIL", f"testbench did not reach its end, see {sim_log}")

    # Judge by the results, since a failed cocotb test leaves the exit code at 0
    if args.kind in RESULT_KINDS:
        if not results.exists():
            return outcome("ERROR", f"no results file, see {sim_log}")
        if failed:
            return outcome("FAIL", failures)
        if ran == 0:
            return outcome("ERROR", f"no test ran ({skipped} skipped)")
        return outcome("PASS", f"{ran} tests" + (f", {skipped} skipped" if skipped else ""))
    return outcome("PASS", "testbench finished")


def first_line(text):
    return text.splitlines()[0] if text.strip() else "(no message)"


def judge_known(issue, outcome):
    """Return (status, reason) of a listed test.

    It is KNOWN only if it ran to its end, failed, and every failure it shows
    is one that its line allows. A listed test that passes keeps PASS.
    """
    if outcome.status != "FAIL":
        return outcome.status, outcome.reason
    if not outcome.ended:
        return "FAIL", f"{outcome.reason}; it did not run to its end, which its known issue does not allow"
    if not outcome.failures:
        return "FAIL", f"{outcome.reason}; no failure message to judge against its known issue"
    others = [failure for failure in outcome.failures if not issue.allows(failure)]
    if others:
        where, message = others[0]
        first = f"{where}: {first_line(message)}" if where else first_line(message)
        return "FAIL", f"{outcome.reason}; {len(others)} of {len(outcome.failures)} failures not allowed by its known issue, first {first}"
    return "KNOWN", f"every failure ({len(outcome.failures)}) allowed by its known issue, first {first_line(outcome.failures[0][1])}"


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
    outcome = simulate(args, out, cpu)
    seconds = time.monotonic() - start

    # Judge a listed test by the failures its line allows
    try:
        known, list_error = read_known(args.known), None
    except ValueError as error:
        known, list_error = {}, error
    issue = known.get(args.name)
    status, reason = judge_known(issue, outcome) if issue else (outcome.status, outcome.reason)

    (out / "status").write_text(f"{status} {reason}\n")
    (out / "seconds").write_text(f"{seconds:.1f} {cpu.total:.1f} {cpu.run:.1f} {args.timeout:g}\n")
    figures = f"{seconds:.1f} s, cpu {cpu.total:.1f} s; {limit_note(args.timeout, cpu.run)}"
    if list_error:
        print(f"ERROR {list_error}", flush=True)

    if status == "PASS":
        stale = f"; its line in {args.known} is stale, so remove it" if issue else ""
        print(f"PASS  {args.name} ({reason}, {figures}{stale})", flush=True)
        return 1 if (issue or list_error) and not args.no_fail else 0
    if status == "KNOWN":
        print(f"KNOWN {args.name} ({reason}, {figures}; known issue: {issue.reason})", flush=True)
        return 1 if list_error and not args.no_fail else 0
    if outcome.log:
        for line in notable_lines(outcome.log):
            print(f"      {args.name}: {line}")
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
    tight, stale = [], []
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
        if status == "PASS" and name in known:
            failed += 1
            stale.append(name)
            print(f"  STALE {name} (passed, but {args.known} lists it; {note})")
        elif status == "PASS":
            passed += 1
            print(f"  PASS  {name} ({note})")
        elif status == "KNOWN" and name in known:
            known_failed += 1
            print(f"  KNOWN {name} ({known[name].reason}; {note})")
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
        print(f"{known_failed} known issues ran and failed only as {args.known} allows")
    if stale:
        print(f"{len(stale)} tests listed in {args.known} passed, so their lines are stale: {' '.join(stale)}")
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
    run.add_argument("--error-lines", default="", help="regular expression of the simulator's error lines")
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
