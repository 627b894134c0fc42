#!/usr/bin/env python3
"""Row-scale cost over every placement of the statistics"""

import argparse
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[1]), str(HERE.parents[2])]
from test_rowscale_place import COST_PLAIN, COST_RESIDUAL, STATS_BASE, STATS_SPAN, STATS_STEP  # noqa: E402

COLUMNS = ["stats", "plain", "residual", "plain_recip", "residual_alpha", "residual_recip"]


def read_part(folder):
    """Return the rows of one part's cost table, or raise ValueError."""
    status = folder / "status"
    if not status.exists():
        raise ValueError(f"{folder.name}: no status, the part did not run")
    state = status.read_text().split()
    if not state or state[0] != "PASS":
        raise ValueError(f"{folder.name}: {' '.join(state) or 'empty status'}")
    table = folder / "costs.csv"
    if not table.exists():
        raise ValueError(f"{folder.name}: passed but wrote no cost table")
    lines = table.read_text().split()
    if not lines or lines[0].split(",") != COLUMNS:
        raise ValueError(f"{folder.name}: the cost table does not start with {','.join(COLUMNS)}")
    rows = []
    for line in lines[1:]:
        try:
            fields = [int(field, 0) for field in line.split(",")]
        except ValueError:
            fields = []
        if len(fields) != len(COLUMNS):
            raise ValueError(f"{folder.name}: cannot read the line {line!r}")
        rows.append(fields)
    if not rows:
        raise ValueError(f"{folder.name}: the cost table holds no placement")
    return rows


def span_text(values):
    return f"{min(values):+d} to {max(values):+d}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--parts", nargs="+", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    # Gather every part
    out = Path(args.out)
    problems, rows = [], []
    if not out.is_dir():
        problems.append(f"{out} is not a folder, so no part ran there")
    for part in args.parts:
        try:
            part_rows = read_part(out / f"rowscale_part_{part}")
        except ValueError as error:
            problems.append(str(error))
            continue
        rows += part_rows
        print(f"rowscale_part_{part}: {len(part_rows)} placements from 0x{part_rows[0][0]:05x}")

    # Check that every placement was measured once
    expected = set(range(STATS_BASE, STATS_BASE + STATS_SPAN, STATS_STEP))
    seen = [row[0] for row in rows]
    missing = sorted(expected - set(seen))
    if missing:
        problems.append(f"{len(missing)} placements not measured, the first at 0x{missing[0]:05x}")
    if len(seen) != len(set(seen)) or set(seen) - expected:
        problems.append("a placement was measured twice or lies outside the span")
    bases = {(row[1], row[2]) for row in rows}
    if len(bases) > 1:
        problems.append(f"the VECs without the row scale took different times in different parts: {sorted(bases)}")

    # Judge the costs against the stated ranges
    plain = [row[3] - row[1] for row in rows]
    residual = [row[4] - row[2] for row in rows] + [row[5] - row[2] for row in rows]
    report = [] if rows else ["no placement was measured"]
    if rows:
        report.append(f"{len(rows)} placements of the statistics from 0x{min(seen):05x} to 0x{max(seen):05x}")
        report.append(f"without the row scale: {rows[0][1]} cycles with ReLU alone, {rows[0][2]} with a residual add")
        report.append(f"row scale with a residual add (alpha and recip): {span_text(residual)} cycles")
        report.append(f"row scale without a residual add (recip): {span_text(plain)} cycles")
        for name, values, limits in (("with a residual add", residual, COST_RESIDUAL), ("without a residual add", plain, COST_PLAIN)):
            least, most = limits
            if least is None or most is None:
                problems.append(f"no stated range for the cost {name}")
            elif min(values) < least or max(values) > most:
                problems.append(f"the cost {name} spans {span_text(values)}, outside the stated {least:+d} to {most:+d}")
    for line in report:
        print(line)
    text = "\n".join(report + [f"FAILED: {problem}" for problem in problems]) + "\n"
    out.mkdir(parents=True, exist_ok=True)
    (out / "rowscale_sweep.txt").write_text(text)
    for problem in problems:
        print(f"FAILED: {problem}")
    print("rowscale-sweep: " + ("FAILED" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
