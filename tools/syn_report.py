#!/usr/bin/env python3
"""Synthesis and layout summaries."""

import argparse
import json
import re
import sys
from pathlib import Path

PERIOD_PS = 2500.0


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def field(text, pattern, path, cast=float):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise ReportError(f"no '{pattern}' in {path}")
    return cast(match.group(1))


def parse_paths(path):
    """Worst paths of report_checks: end, start, slack and cells on the path."""
    text = read(path)
    paths = []
    for block in re.split(r"\n(?=Endpoint )", text.strip()):
        if not block.startswith("Endpoint "):
            continue
        end = re.match(r"Endpoint (\S+), slack (\S+)", block)
        start = re.search(r"^Startpoint ([^,\s]+)", block, re.MULTILINE)
        if not end or not start:
            raise ReportError(f"unparsed path in {path}")
        arcs = re.findall(r"^.* -> \S+ \(\S+\)", block, re.MULTILINE)
        depth = len([arc for arc in arcs if "/CLK ->" not in arc])
        paths.append(
            {
                "end": end.group(1),
                "start": start.group(1),
                "slack": float(end.group(2)),
                "depth": depth,
            }
        )
    if not paths:
        raise ReportError(f"no timed path in {path}")
    return paths


def parse_block(folder):
    """Figures of one synthesis run."""
    results_path = folder / "results.rpt"
    results = read(results_path)
    log_path = folder / "syn.log"
    log = read(log_path)
    block = {
        "name": folder.name if folder.name != "syn" else f"pnr/{folder.parent.name}",
        "cells": field(results, r"^cells (\d+)", results_path, int),
        "registers": field(results, r"^registers (\d+)", results_path, int),
        "area": field(results, r"^area (\S+)", results_path),
        "wns": field(results, r"^worst slack (\S+)", results_path),
        "tns": field(read(folder / "tns.rpt"), r"^tns (\S+)", folder / "tns.rpt"),
        "estimate": None,
        "paths": parse_paths(folder / "paths.rpt"),
    }
    field(read(folder / "wns.rpt"), r"^wns (\S+)", folder / "wns.rpt")

    # Slack by the estimate of the layout, the figure that synthesis aims at
    note = re.search(r"\[FLOW-040\] .*?(met with|missed by) (-?\d+) ps", log)
    if not note:
        raise ReportError(f"no FLOW-040 note in {log_path}")
    slack = float(note.group(2))
    block["estimate"] = slack if note.group(1) == "met with" else -slack
    for name in ("cells.rpt", "area.rpt", "net.v"):
        read(folder / name)
    return block


def summary_line(block):
    return (
        f"{block['name']:<16} cells {block['cells']:>8}  area {block['area']:>10.1f} um2  "
        f"WNS {block['wns']:>8.1f} ps  TNS {block['tns']:>10.1f} ps  "
        f"layout estimate {block['estimate']:>7.1f} ps  at {PERIOD_PS / 1000:.1f} ns"
    )


def unit_of(pin):
    """The first two instance levels of a register pin, without indexes. Inside
    a kept module, such as the PE, its instance and the first level in it."""
    name = re.sub(r"\[\d+\]", "", pin).rsplit("/", 1)[0]
    if "/" in name:
        outer, inner = name.split("/", 1)
        levels = inner.split(".")[:-1]
        return "/".join([outer] + levels[:1])
    levels = name.split(".")[:-1]
    return ".".join(levels[:2]) or "top"


def unit_paths(folder):
    """The worst path into each unit, worst first, where the run wrote them."""
    path = folder / "units.rpt"
    if not path.is_file():
        return []
    paths = parse_paths(path)
    for entry in paths:
        entry["unit"] = unit_of(entry["end"])
    return sorted(paths, key=lambda entry: entry["slack"])


def check(folders):
    for folder in folders:
        block = parse_block(Path(folder))
        print("synth " + summary_line(block))
        for path in block["paths"]:
            print(
                f"    {path['slack']:>8.1f} ps  depth {path['depth']:>3}  "
                f"{path['start']} -> {path['end']}"
            )
        units = unit_paths(Path(folder))
        if units:
            print("  worst path into each unit:")
        for path in units:
            print(
                f"    {path['slack']:>8.1f} ps  depth {path['depth']:>3}  {path['unit']:<24} "
                f"{path['start']} -> {path['end']}"
            )


def summary(folders):
    if not folders:
        raise ReportError("no synthesis results to summarize")
    for folder in folders:
        print(summary_line(parse_block(Path(folder))))


def proofs(folder):
    """Names of the equivalence proofs of one block, and the run time in s of those that passed."""
    listing = folder / "eq" / "proofs.txt"
    names = read(listing).split()
    if not names:
        raise ReportError(f"no proof named in {listing}")
    passed = {}
    for name in names:
        path = folder / "eq" / name / "passed"
        if path.is_file():
            text = path.read_text().strip()
            passed[name] = int(text) if text.isdigit() else None
    return names, passed


PNR_KEYS = (
    "cells", "area", "ports", "port_delay_misses", "unrouted_nets", "drc_count",
    "wc_setup", "wc_hold", "bc_setup", "bc_hold",
    "wc_setup_tns", "wc_hold_tns", "bc_setup_tns", "bc_hold_tns",
)
PNR_COLUMNS = (
    ("Block", 12), ("Cells", 7), ("Area um2", 9), ("WC setup", 15), ("WC hold", 13),
    ("BC setup", 15), ("BC hold", 13), ("Unrouted", 8), ("DRC", 4), ("Min/max delays", 14),
    ("Equivalence", 20), ("From X", 9), ("Result", 7),
)


# Hold slack that every laid-out block keeps at both corners, in ps
HOLD_FLOOR_PS = 20


def pnr(folders):
    """One table row per laid-out block from the sign-off report; fails on any miss."""
    rows = []
    misses = []
    times = []
    for folder in folders:
        folder = Path(folder)
        path = folder / "flow" / "signoff.json"
        try:
            figures = json.loads(read(path))
        except json.JSONDecodeError as error:
            raise ReportError(f"unparsed {path}: {error}") from error
        for key in PNR_KEYS:
            if not isinstance(figures.get(key), (int, float)):
                raise ReportError(f"no figure {key} in {path}")
        names, passed = proofs(folder)
        xsim_log = folder / "xsim" / "sim.log"
        known = xsim_log.is_file() and re.search(r"^PASS", xsim_log.read_text(), re.MULTILINE)
        slacks = [figures[key] for key in ("wc_setup", "wc_hold", "bc_setup", "bc_hold")]
        holds = [figures[key] for key in ("wc_hold", "bc_hold")]
        block_misses = [
            text
            for text, missed in (
                ("negative slack", min(slacks) < 0),
                (f"hold slack below {HOLD_FLOOR_PS} ps", min(holds) < HOLD_FLOOR_PS),
                ("unrouted nets", figures["unrouted_nets"] != 0),
                ("router DRC violations", figures["drc_count"] != 0),
                ("ports without a minimum or maximum delay", figures["port_delay_misses"] != 0),
                ("equivalence not proved: " + " ".join(n for n in names if n not in passed), len(passed) < len(names)),
                ("control outputs unknown from X", not known),
            )
            if missed
        ]
        misses += [f"{folder.name}: {text}" for text in block_misses]
        proof_time = sum(t for t in passed.values() if t is not None)
        rows.append(
            (
                folder.name, str(figures["cells"]), f"{figures['area']:.1f}",
                *(f"{figures[key]:+.1f}/{figures[key + '_tns']:.1f}" for key in ("wc_setup", "wc_hold", "bc_setup", "bc_hold")),
                str(figures["unrouted_nets"]), str(figures["drc_count"]),
                f"all {figures['ports']}" if not figures["port_delay_misses"] else f"{figures['port_delay_misses']} missing",
                f"proved {len(passed)}/{len(names)} {proof_time} s", "known" if known else "NOT KNOWN",
                "met" if not block_misses else "MISSED",
            )
        )
        times.append(
            f"{folder.name} proofs: "
            + ", ".join(
                f"{name} " + ("not proved" if name not in passed else f"{passed[name]} s" if passed[name] is not None else "proved")
                for name in names
            )
        )
    print("  ".join(f"{title:<{width}}" for title, width in PNR_COLUMNS))
    for row in rows:
        print("  ".join(f"{cell:<{width}}" for cell, (_, width) in zip(row, PNR_COLUMNS)))
    print("Slacks are worst/total negative in ps at 2.5 ns. WC is the slow corner, BC the fast one.")
    print(f"Hold slack must be at least {HOLD_FLOOR_PS} ps at both corners.")
    print("Min/max delays counts the ports that have both. Proof times add up the proofs of the block.")
    for line in times:
        print(line)
    if misses:
        for miss in misses:
            print(f"pnr MISSED {miss}")
        raise ReportError("a laid-out block misses its sign-off figures")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("mode", choices=("check", "summary", "pnr"))
    parser.add_argument("folders", nargs="*")
    args = parser.parse_args()
    try:
        {"check": check, "summary": summary, "pnr": pnr}[args.mode](args.folders)
    except ReportError as error:
        print(f"syn_report: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
