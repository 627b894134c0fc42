#!/usr/bin/env python3
"""Coverage merge and report"""

import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]


def parse_key(key):
    fields = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            name, value = part.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise ValueError(f"{path}: cannot parse line: {line[:80]}")
            yield parse_key(match.group(1)), int(match.group(2))


def source_path(name):
    path = Path(name)
    if path.is_absolute():
        try:
            path = path.resolve().relative_to(ROOT)
        except ValueError:
            return None
    return path.as_posix()


def read_exclusions(path):
    """Exclusions as (file, first, last, reason, line number, scope); a line without a reason is an error.

    A rule on a dv/bind/ line may end in '@TOP', which limits it to the
    instances of that testbench top.
    """
    rules = []
    pattern = re.compile(r"^(\S+?):(\d+)(?:-(\d+))?(?:@(\S+))?\s+(\S.*)$")
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = pattern.match(text)
        if not match:
            raise ValueError(f"{path}:{number}: expected 'file:line[-line][@top] reason', got: {text}")
        first = int(match.group(2))
        last = int(match.group(3) or first)
        rules.append((match.group(1), first, last, match.group(5), number, match.group(4)))
    return rules


def unit_of(path):
    """Unit of an RTL file (rtl/<unit>/) or of a checker or cover module (dv/bind/<unit>/)."""
    parts = path.split("/")
    if parts[0] == "rtl" and len(parts) > 2:
        return parts[1]
    if parts[:2] == ["dv", "bind"] and len(parts) > 3:
        return parts[2]
    return parts[0]


def declared_covers(units):
    """Covergroup names, and files with cover property statements, of the bound modules."""
    groups, files = set(), set()
    for source in sorted((ROOT / "dv" / "bind").rglob("*.sv")):
        path = source.relative_to(ROOT).as_posix()
        if units and unit_of(path) not in units:
            continue
        text = source.read_text()
        groups.update(re.findall(r"^\s*covergroup\s+(\w+)", text, re.MULTILINE))
        if re.search(r"\bcover\s+property\b", text):
            files.add(path)
    return groups, files


def statement_lines(spec, line):
    """Source lines of a block point, from its list such as '2,4-5'."""
    numbers = []
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        numbers.extend(range(int(first), int(last or first) + 1))
    return numbers or [line]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="build folder of the coverage regression")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, default=90.0, help="line and branch target in percent")
    parser.add_argument("--units", default="",
                        help="judge only these units' files and exclusions (names separated by commas), "
                             "for a run of their own tests")
    parser.add_argument("tests", nargs="+", help="tests whose coverage is merged")
    args = parser.parse_args()
    units = set(filter(None, args.units.split(",")))

    build = Path(args.build)
    out = build / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    failures = []

    # Collect every test's data
    inputs = []
    for test in args.tests:
        data = build / "test" / test / "coverage.dat"
        if data.is_file():
            inputs.append(str(data))
        else:
            failures.append(f"{test}: no coverage data at {data}")
    print(f"coverage: merging {len(inputs)} of {len(args.tests)} tests", flush=True)

    # Merge with the simulator's own tool
    merged = out / "merged.dat"
    if inputs:
        merged.unlink(missing_ok=True)
        try:
            result = subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs,
                                    capture_output=True, text=True)
        except OSError as error:
            result = subprocess.CompletedProcess([], 1, "", f"{error}\n")
        if result.returncode != 0 or not merged.is_file():
            print(result.stdout + result.stderr)
            failures.append("verilator_coverage merge failed")
    if not merged.is_file():
        for failure in failures:
            print(f"coverage: FAILED {failure}")
        return 1

    rules = read_exclusions(args.exclusions)
    judged_rules = [rule for rule in rules if not units or unit_of(rule[0]) in units]
    used_rules = set()

    def excluded_by(path, line, instance=""):
        rule = next((r for r in judged_rules if r[0] == path and r[1] <= line <= r[2]
                     and (r[5] is None or instance.split(".")[0] == r[5])), None)
        if rule is not None:
            used_rules.add(rule[4])
        return rule is not None

    # Fold instances of one source point together. Covergroup bins and cover
    # properties are excluded by the file and line of their declaration.
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    bins = collections.defaultdict(int)
    bin_places = {}
    covers = collections.defaultdict(int)
    excluded, excluded_covers = 0, 0
    seen_groups, seen_cover_files = set(), set()
    for fields, count in read_points(merged):
        kind = fields.get("t", "")
        path = source_path(fields.get("f", ""))
        if path is None or (units and unit_of(path) not in units):
            continue
        line = int(fields.get("l", 0))
        if kind == "covergroup":
            name = fields.get("h", "")
            seen_groups.add(name.split(".")[0])
            if excluded_by(path, line, name):
                excluded_covers += 1
            else:
                bins[name] += count
                bin_places[name] = (path, line)
            continue
        if kind == "user":
            seen_cover_files.add(path)
            if excluded_by(path, line, fields.get("h", "")):
                excluded_covers += 1
            else:
                covers[(path, line, fields.get("o", ""), fields.get("h", ""))] += count
            continue
        if not path.startswith("rtl/"):
            continue
        if excluded_by(path, line):
            excluded += 1
            continue
        point = (path, line, fields.get("n", ""))
        if kind not in ("line", "branch"):
            continue

        # A point is a block; count each source line of it
        for number in statement_lines(fields.get("S", ""), line):
            lines[(path, number, "")] += count
        if kind == "branch" or fields.get("o") == "case":
            branches[point] += count

    # Sum per unit
    rows = []
    for unit in sorted({unit_of(p[0]) for p in list(lines) + list(branches)}) + ["all"]:
        unit_lines = [c for p, c in lines.items() if unit in ("all", unit_of(p[0]))]
        unit_branches = [c for p, c in branches.items() if unit in ("all", unit_of(p[0]))]
        line_hit = sum(1 for c in unit_lines if c)
        branch_hit = sum(1 for c in unit_branches if c)
        rows.append((unit, line_hit, len(unit_lines), branch_hit, len(unit_branches)))

    report = []
    report.append(f"{'unit':10} {'lines':>16} {'':>7} {'branches':>16} {'':>7}")
    for unit, line_hit, line_total, branch_hit, branch_total in rows:
        report.append(f"{unit:10} {line_hit:7d} / {line_total:6d} {percent(line_hit, line_total):6.1f}% "
                      f"{branch_hit:7d} / {branch_total:6d} {percent(branch_hit, branch_total):6.1f}%")
    report.append(f"{excluded} line and branch points and {excluded_covers} cover points excluded by {len(used_rules)} "
                  f"of {len(judged_rules)} rules in {args.exclusions}")
    if units:
        report.append(f"judged units: {' '.join(sorted(units))}; {len(rules) - len(judged_rules)} rules of other units "
                      f"not judged")

    # List what no test reached
    uncovered_lines = sorted({(p[0], p[1]) for p, c in lines.items() if not c})
    uncovered_branches = sorted({(p[0], p[1]) for p, c in branches.items() if not c})
    missed_bins = sorted(h for h, c in bins.items() if not c)
    missed_covers = sorted(k for k, c in covers.items() if not c)
    groups = collections.defaultdict(lambda: [0, 0])
    for name, count in bins.items():
        group = name.split(".")[0]
        groups[group][1] += 1
        groups[group][0] += 1 if count else 0
    report.append("")
    report.append(f"{'covergroup':32} {'bins hit':>16}")
    for group, (hit, total) in sorted(groups.items()):
        report.append(f"{group:32} {hit:7d} / {total:6d}")
    if covers:
        report.append(f"cover properties: {sum(1 for c in covers.values() if c)} of {len(covers)} hit")
    else:
        report.append("cover properties: none in the coverage data")

    with open(out / "uncovered.txt", "w") as handle:
        handle.write("# lines\n")
        handle.writelines(f"{f}:{l}\n" for f, l in uncovered_lines)
        handle.write("# branches\n")
        handle.writelines(f"{f}:{l}\n" for f, l in uncovered_branches)
        handle.write("# covergroup bins\n")
        handle.writelines(f"{bin_places[h][0]}:{bin_places[h][1]} {h}\n" for h in missed_bins)
        handle.write("# cover properties\n")
        handle.writelines(f"{f}:{l} {h}\n" for f, l, o, h in missed_covers)
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"coverage: {len(uncovered_lines)} lines, {len(uncovered_branches)} branches, "
          f"{len(missed_bins)} covergroup bins and {len(missed_covers)} cover properties not hit, "
          f"listed in {out / 'uncovered.txt'}")

    # Judge the cover points and the exclusions
    for name in missed_bins:
        failures.append(f"covergroup bin {name} ({bin_places[name][0]}:{bin_places[name][1]}) not hit")
    for path, line, _, name in missed_covers:
        failures.append(f"cover property {name} ({path}:{line}) not hit")
    for rule in judged_rules:
        if rule[4] not in used_rules:
            failures.append(f"exclusion on line {rule[4]} of {args.exclusions} ({rule[0]}:{rule[1]}"
                            f"{'-' + str(rule[2]) if rule[2] != rule[1] else ''}) matches no point")

    # Fail on bound cover modules that left no data
    declared_groups, cover_files = declared_covers(units)
    for group in sorted(declared_groups - seen_groups):
        failures.append(f"covergroup {group} is declared under dv/bind but has no bins in the coverage data")
    for path in sorted(cover_files - seen_cover_files):
        failures.append(f"{path} holds cover properties but none is in the coverage data")

    # Judge the totals against the target
    _, line_hit, line_total, branch_hit, branch_total = rows[-1]
    if line_total == 0 or branch_total == 0:
        failures.append("no line or branch point of the RTL was found")
    if percent(line_hit, line_total) < args.target:
        failures.append(f"lines {percent(line_hit, line_total):.1f}% under the {args.target:g}% target")
    if percent(branch_hit, branch_total) < args.target:
        failures.append(f"branches {percent(branch_hit, branch_total):.1f}% under the {args.target:g}% target")
    for failure in failures:
        print(f"coverage: FAILED {failure}")
    if not failures:
        print("coverage: passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
