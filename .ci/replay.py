#!/usr/bin/env python3
"""CI schedule replay"""

import argparse
import csv
import random
import re
import subprocess
import sys
from pathlib import Path

# Figures that no log gives, measured once on this tree and used as estimates
SLANG_CPU = {"inference": 0.6, "training": 0.6}
SLANG_UNIT_CPU = 0.2
ELAB_CPU = {"inference": 4.2, "training": 4.2, "array": 1.8, "vq": 0.7, "spm": 0.5}
ELAB_UNIT_CPU = 0.3
HARNESS_CPU = 0.3
MUTANT_OVERHEAD_CPU = 1.8
SUMMARY_CPU = 0.3
COVERAGE_REPORT_CPU = 10.0
VERILATE_SHARE = 0.1
FIGURES = re.compile(r"^(PASS|FAIL|ERROR|TIMEOUT|BUILT)\s+(\S+) \((?:.*?, )?([\d.]+) s, cpu ([\d.]+) s")


def read_figures(log):
    """Return {name: cpu} of the runs or builds that a regression log reports."""
    runs, builds = {}, {}
    for line in Path(log).read_text().splitlines():
        match = FIGURES.match(line)
        if match:
            target = builds if match.group(1) == "BUILT" else runs
            target[match.group(2)] = float(match.group(4))
    return runs, builds


def read_seconds(folder, name):
    """Return the CPU seconds of a test folder's seconds file, or None."""
    try:
        return float((Path(folder) / name / "seconds").read_text().split()[1])
    except (OSError, IndexError, ValueError):
        return None


def make_plan(args):
    """Return the ordered lists of the test, coverage, lint and formal steps from make."""
    rule = ("print-plan: ; @echo TESTS $(TESTS_ORDERED); echo BUILDS $(COVERAGE_BUILD_ORDER); "
            "echo RUNS $(COVERAGE_ORDER); "
            "echo BUILDER $(foreach t,$(COVERAGE_TESTS),$t:$(coverage_builder_$(call coverage_model,$t))); "
            "echo FORMAL $(FORMAL_NAMES); echo LINT $(CHECKED_BUILDS) $(CHECKED_UNITS)")
    output = subprocess.run(
        ["make", "-s", "--no-print-directory", f"--eval={rule}", "SIM=verilator", "SIM_COVERAGE=1",
         f"BUILD={args.scratch}", "print-plan"],
        check=True, capture_output=True, text=True).stdout
    plan = {}
    for line in output.splitlines():
        key, _, rest = line.partition(" ")
        plan[key] = rest.split()
    plan["BUILDER"] = dict(item.split(":") for item in plan["BUILDER"])
    return plan


def read_mutants(ci, table):
    """Return the CPU seconds of each enabled mutant's test run, in table order."""
    figures = []
    with open(table, newline="") as handle:
        for row in csv.DictReader(handle):
            if row["enabled"].strip().lower() != "yes":
                continue
            cpu = read_seconds(Path(ci) / "build/mutants" / row["id"] / "build/test", row["test"])
            if cpu is None:
                sys.exit(f"replay: no figures for mutant {row['id']}")
            figures.append(cpu)
    return figures


def read_run(args):
    """Return make's lists and the CPU seconds of every job of the run in args.ci."""
    ci = Path(args.ci)
    plan = make_plan(args)
    runs, _ = read_figures(ci / "build/ci/test.log")
    coverage_runs, builds = read_figures(ci / "build/ci/coverage.log")
    for name in plan["TESTS"]:
        if name not in runs:
            runs[name] = read_seconds(ci / "build/test", name)
    for name in plan["RUNS"]:
        if name not in coverage_runs:
            coverage_runs[name] = read_seconds(ci / "build/coverage/test", name)
    missing = [name for name in plan["TESTS"] if runs.get(name) is None]
    missing += [name for name in plan["RUNS"] if coverage_runs.get(name) is None]
    missing += [name for name in plan["BUILDS"] if name not in builds]
    if missing:
        sys.exit(f"replay: no figures for {' '.join(missing)}")

    # Verilator's lint report and the proofs' logs give their own CPU time
    lint = {}
    for unit in plan["LINT"]:
        logs = list(ci.glob(f"build/lint/{unit}.*.verilator.log"))
        if not logs:
            sys.exit(f"replay: no lint log of {unit}")
        lint[unit] = 0.0
        for log in logs:
            match = re.search(r"cpu ([\d.]+) s", log.read_text())
            if not match:
                sys.exit(f"replay: no CPU figure in {log}")
            lint[unit] += float(match.group(1))
    formal = {}
    for name in plan["FORMAL"]:
        match = re.search(r"Elapsed process time .*\((\d+)\)", (ci / f"build/formal/{name}.log").read_text())
        if not match:
            sys.exit(f"replay: no process time in the log of {name}")
        formal[name] = max(float(match.group(1)), 0.5)
    mutants = read_mutants(ci, args.table)

    # Scale the figures as a faster simulator or model would
    return plan, {
        "runs": {name: max(cpu / args.test_speedup - args.test_saving, 0.5) for name, cpu in runs.items()},
        "mutants": [max(cpu / args.test_speedup - args.test_saving, 0.5) for cpu in mutants],
        "coverage": {name: cpu / args.coverage_speedup for name, cpu in coverage_runs.items()},
        "builds": {name: cpu / args.build_speedup for name, cpu in builds.items()},
        "lint": lint,
        "formal": formal,
    }


class Job:
    """A leaf job: CPU seconds of a serial part, then of a part on `width` cores.

    A job with `pieces` runs them `width` at a time, as the mutant runner does.
    """

    def __init__(self, name, cpu, width=1, serial=0.0, pieces=None):
        self.name = name
        self.serial = serial
        self.parallel = cpu - serial
        self.width = width
        self.pieces = list(pieces) if pieces else None
        self.active = []
        self.start = self.end = None

    def threads(self):
        """Return the widths of the job's running threads."""
        if self.pieces is not None:
            while len(self.active) < self.width and self.pieces:
                self.active.append(self.pieces.pop(0))
            return [1] * len(self.active)
        if self.serial > 1e-9:
            return [1]
        return [self.width]

    def advance(self, seconds, rate):
        if self.pieces is not None:
            self.active = [left - seconds * rate for left in self.active]
            self.active = [left for left in self.active if left > 1e-9]
        elif self.serial > 1e-9:
            self.serial -= seconds * rate
        else:
            self.parallel -= seconds * rate * self.width

    def time_to_event(self, rate):
        if self.pieces is not None:
            return min(self.active) / rate if self.active else 0.0
        if self.serial > 1e-9:
            return self.serial / rate
        return max(self.parallel, 0.0) / (rate * self.width)

    def done(self):
        if self.pieces is not None:
            return not self.pieces and not self.active
        return self.serial <= 1e-9 and self.parallel <= 1e-9


class Make:
    """A make process: items in traversal order, each a Job or a Make, with prerequisites."""

    def __init__(self, name, items, deps=None):
        self.name = name
        self.items = items
        self.deps = deps or {}
        self.state = {item.name: "pending" for item in items}
        self.running = 0
        self.cursor = 0
        self.blocked = None
        self.parent = None
        self.start = self.end = None

    def ready(self, item):
        deps = self.deps.get(item.name, ())
        return self.state[item.name] == "pending" and all(self.state[name] == "done" for name in deps)

    def finished(self):
        return all(state == "done" for state in self.state.values())


class Replay:
    """Jobserver replay: one pool of slots, each make with one slot of its own."""

    def __init__(self, top, slots, cores, policy, seed):
        self.top = top
        self.tokens = slots - 1
        self.cores = cores
        self.policy = policy
        self.random = random.Random(seed)
        self.queue = []
        self.starting = []
        self.running = []
        self.jobs = []
        self.now = 0.0
        self.busy = 0.0
        self.excess = 0.0
        self.peak = 0

    def launch(self, make, item):
        make.state[item.name] = "running"
        make.running += 1
        item.start = self.now
        if isinstance(item, Make):
            # A sub-make starts once its parent has walked on
            item.parent = make
            self.starting.append(item)
        else:
            item.owner = make
            self.running.append(item)
            self.jobs.append(item)

    def scan(self, make):
        """Walk the make's items from its cursor, starting what is ready, until a token is missing."""
        if make.start is None:
            make.start = self.now
        while make.cursor < len(make.items):
            item = make.items[make.cursor]
            if make.ready(item):
                if make.running > 0:
                    if self.tokens > 0:
                        self.tokens -= 1
                    else:
                        make.blocked = item
                        self.queue.append(make)
                        return
                self.launch(make, item)
            make.cursor += 1
        make.cursor = len(make.items)
        if make.finished() and make.running == 0:
            self.finish(make)

    def finish(self, item):
        item.end = self.now
        make = item.parent if isinstance(item, Make) else item.owner
        if make is None:
            return
        make.state[item.name] = "done"
        make.running -= 1
        blocked = make.blocked is not None
        if make.running > 0:
            self.release(make)

        # A make that waits for a token takes its own slot once it has no job
        # left, and a make that waits for a job walks its items again
        if blocked and make.blocked is not None and make.running == 0:
            self.queue.remove(make)
            item, make.blocked = make.blocked, None
            self.launch(make, item)
            make.cursor += 1
            self.scan(make)
        elif not blocked:
            make.cursor = 0
            self.scan(make)

    def release(self, owner):
        """Hand a token back to the pool and to the next make that waits for one."""
        if not self.queue:
            self.tokens += 1
            return
        if self.policy == "self" and owner in self.queue:
            make = owner
        elif self.policy == "random":
            make = self.random.choice(self.queue)
        else:
            make = self.queue[0]
        self.queue.remove(make)
        blocked, make.blocked = make.blocked, None
        self.launch(make, blocked)
        make.cursor += 1
        self.scan(make)

    def settle(self):
        while self.starting:
            self.scan(self.starting.pop(0))

    def run(self):
        self.scan(self.top)
        self.settle()
        while self.running:
            threads = {job: job.threads() for job in self.running}
            demand = sum(sum(widths) for widths in threads.values())
            rate = min(1.0, self.cores / demand) if demand else 1.0
            step = min(job.time_to_event(rate) for job in self.running)
            for job in self.running:
                job.advance(step, rate)
            self.busy += step * min(demand, self.cores)
            self.excess += step * max(demand - self.cores, 0)
            self.peak = max(self.peak, demand)
            self.now += step
            for job in [job for job in self.running if job.done()]:
                self.running.remove(job)
                self.finish(job)
            self.settle()
        return self.now


def build_run(args, plan, figures, slots):
    """Return the top make of one CI run, as .ci/steps.mk lays it out."""
    runs, builds, coverage_runs, mutants = (figures[key] for key in ("runs", "builds", "coverage", "mutants"))
    build_jobs = max(slots // 8, 1) if args.build_jobs is None else args.build_jobs
    mutant_jobs = slots if args.mutant_jobs is None else args.mutant_jobs

    # Lint and elaboration
    lint_jobs = [Job(f"lint-{unit}", figures["lint"][unit] + SLANG_CPU.get(unit, SLANG_UNIT_CPU))
                 for unit in plan["LINT"]]
    lint = Make("lint", lint_jobs + [Job("lint-end", 0.0)], {"lint-end": [job.name for job in lint_jobs]})
    elab_jobs = [Job(f"elab-{unit}", ELAB_CPU.get(unit, ELAB_UNIT_CPU)) for unit in plan["LINT"]]
    elab = Make("elab", elab_jobs + [Job("elab-end", 0.0)], {"elab-end": [job.name for job in elab_jobs]})

    # Regression
    test_jobs = [Job(f"test-{name}", runs[name] + HARNESS_CPU) for name in plan["TESTS"]]
    test = Make("test", test_jobs + [Job("test-summary", SUMMARY_CPU)],
                {"test-summary": [job.name for job in test_jobs]})

    # Mutants, run by one job of the pool
    mutant = Make("mutants", [Job("mutant-runner", sum(mutants) + MUTANT_OVERHEAD_CPU * len(mutants), mutant_jobs,
                                  pieces=[cpu + MUTANT_OVERHEAD_CPU for cpu in mutants])])

    # Coverage: model builds, then runs once their model is built
    build_items = []
    for name in plan["BUILDS"]:
        cpu = builds[name]
        build_items.append(Job(f"build-{name}", cpu, build_jobs, serial=cpu * VERILATE_SHARE))
    run_items = [Job(f"cov-{name}", coverage_runs[name] + HARNESS_CPU) for name in plan["RUNS"]]
    deps = {f"cov-{name}": [f"build-{plan['BUILDER'][name]}"] for name in plan["RUNS"]}
    deps["coverage-report"] = [job.name for job in build_items + run_items]
    coverage = Make("coverage", build_items + run_items + [Job("coverage-report", COVERAGE_REPORT_CPU + SUMMARY_CPU)],
                    deps)

    # Proofs
    proofs = [Job(f"formal-{name}", figures["formal"][name]) for name in plan["FORMAL"]]
    formal = Make("formal", proofs + [Job("formal-end", 0.0)], {"formal-end": [job.name for job in proofs]})

    # The chain's steps run one after the other, in one job of the top make or
    # as targets of their own that each take a slot
    steps = {"lint": lint, "test": test, "elab": elab, "mutants": mutant, "coverage": coverage, "formal": formal}
    chain = ["lint", "test", "elab", "mutants"]
    deps = {name: [previous] for previous, name in zip(chain, chain[1:])}
    if args.layout == "chain":
        return Make("ci", [Make("chain", [steps[name] for name in chain], deps), coverage, formal]), steps
    return Make("ci", [steps[name] for name in chain] + [coverage, formal], deps), steps


def total_cpu(make):
    total = 0.0
    for item in make.items:
        if isinstance(item, Make):
            total += total_cpu(item)
        elif item.pieces is not None:
            total += sum(item.pieces)
        else:
            total += item.serial + item.parallel
    return total


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ci", default=".", help="clone whose build/ holds the logs of a full CI run")
    parser.add_argument("--slots", type=int, nargs="+", default=[2, 8])
    parser.add_argument("--cores", type=int, help="cores that share the jobs (default one per slot)")
    parser.add_argument("--layout", default="chain", choices=["chain", "steps"],
                        help="the chain of steps in one job of the top make, or as targets of their own")
    parser.add_argument("--policy", default="fifo", choices=["fifo", "self", "random"],
                        help="which waiting make takes a released token")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-jobs", type=int, help="compile jobs of a Verilator model (default slots/8)")
    parser.add_argument("--mutant-jobs", type=int, help="tests the mutant runner runs at once (default slots)")
    parser.add_argument("--coverage-speedup", type=float, default=1.0, help="divide coverage runs by this")
    parser.add_argument("--build-speedup", type=float, default=1.0, help="divide model builds by this")
    parser.add_argument("--test-saving", type=float, default=0.0, help="seconds off each simulator run")
    parser.add_argument("--test-speedup", type=float, default=1.0, help="divide simulator runs by this")
    parser.add_argument("--scratch", default="build/replay", help="build folder that make names but never writes")
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--timeline", action="store_true", help="print each step's start and end")
    args = parser.parse_args()

    plan, figures = read_run(args)

    for slots in args.slots:
        top, steps = build_run(args, plan, figures, slots)
        cpu = total_cpu(top)
        replay = Replay(top, slots, args.cores or slots, args.policy, args.seed)
        makespan = replay.run()
        top, _ = build_run(args, plan, figures, slots)
        chain = Replay(top, 10000, 10000, args.policy, args.seed).run()
        cores = args.cores or slots
        bound = max(cpu / min(slots, cores), chain)
        print(f"{slots} slots: makespan {makespan:.0f} s, cpu {cpu:.0f} s, bound {cpu / min(slots, cores):.0f} s "
              f"(cpu / slots), longest chain {chain:.0f} s, {100 * (makespan / bound - 1):.1f}% over, "
              f"cores idle {cores * makespan - replay.busy:.0f} core-s, threads beyond the cores "
              f"{replay.excess:.0f} thread-s (peak {replay.peak})")
        if args.timeline:
            for name, step in steps.items():
                print(f"  {name:<9} {step.start:7.0f} {step.end:7.0f}")
            print("  last jobs to end:")
            for job in sorted(replay.jobs, key=lambda job: job.end)[-6:]:
                print(f"    {job.name:<34} {job.start:7.0f} {job.end:7.0f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
