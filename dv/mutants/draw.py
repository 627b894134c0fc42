#!/usr/bin/env python3
"""Draw RTL lines for mutants and pick each one's fault."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "enabled"]

# Lines that only declare, open or close a scope
DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|shortint|longint|genvar|input|output|inout|"
    r"parameter|localparam|typedef|struct|union|enum|module|endmodule|package|endpackage|"
    r"import|export|function|endfunction|task|endtask|interface|endinterface|modport|"
    r"generate|endgenerate|begin|end|endcase|default|always_ff|always_comb|always_latch|"
    r"always|initial|final|assert|assume|cover|property|endproperty|sequence|endsequence)\b"
)
SCOPE_ONLY = re.compile(r"^(end|begin|else|endcase|\)|\}|\);|\};|;|,)[\s:\w;,]*$")
PORT_CONNECTION = re.compile(r"^\.\w+\s*\(")

# Reset branches and lint sinks, where a fault is trivial or has no effect
RESET_BRANCH = re.compile(r"^if\s*\(\s*!\s*rst_n\s*\)")
LINT_SINK = re.compile(r"^(assign\s+)?unused\w*\s*=")

# Names that mark a line as datapath rather than control
DATAPATH_NAMES = re.compile(
    r"(data|sum|prod|exp|mant|frac|sig|acc|word|value|operand|shift|align|elem|scale|"
    r"byte|lane|result|carry|bits|mask)",
    re.IGNORECASE,
)


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def matching_paren(text, start):
    """Return the index of the parenthesis closing the one at start, or -1."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def expression_spans(code):
    """Return (start, end) spans of code that hold expressions, not targets."""
    spans = []
    for match in re.finditer(r"\b(if|while)\s*\(", code):
        close = matching_paren(code, match.end() - 1)
        if close > 0:
            spans.append((match.end(), close))

    # Right-hand side of the first assignment at bracket depth 0
    depth = 0
    for index, char in enumerate(code):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and char == "=" and index > 0:
            before = code[index - 1]
            after = code[index + 1] if index + 1 < len(code) else ""
            if after == "=" or before in "=!><":
                if before == "<" and (index < 2 or code[index - 2] != "<"):
                    spans.append((index + 1, len(code)))
                    break
                continue
            spans.append((index + 1, len(code)))
            break
    return spans


def inside(spans, start, end):
    return any(low <= start and end <= high for low, high in spans)


def bracket_depth(code, position):
    return code[:position].count("[") - code[:position].count("]")


def faults(code):
    """Return (old, new, start, end) faults that the fixed operator list allows on a line."""
    spans = expression_spans(code)
    found = []

    def add(start, end, new):
        found.append((code[start:end], new, start, end))

    # Equality
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        if inside(spans, match.start(), match.end()):
            add(match.start(), match.end(), "!=" if match.group() == "==" else "==")

    # Logical and, or
    for match in re.finditer(r"&&|\|\|", code):
        if inside(spans, match.start(), match.end()):
            add(match.start(), match.end(), "||" if match.group() == "&&" else "&&")

    # Binary add and subtract, outside selects
    for match in re.finditer(r"(?<=[\w\)\]'])\s*([+-])(?![+\-:=])", code):
        position = match.start(1)
        if bracket_depth(code, position) == 0 and inside(spans, position, position + 1):
            add(position, position + 1, "-" if match.group(1) == "+" else "+")

    # Relations
    for match in re.finditer(r"(?<![<>=!\-|])(<=|>=|<|>)(?![<>=])", code):
        if inside(spans, match.start(), match.end()):
            swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
            add(match.start(), match.end(), swap[match.group()])

    # Inverted condition
    for match in re.finditer(r"\bif\s*\(", code):
        close = matching_paren(code, match.end() - 1)
        if close > 0:
            condition = code[match.end():close]
            add(match.end(), close, f"!({condition})")

    # Single-bit constants
    for match in re.finditer(r"1'b[01]", code):
        if inside(spans, match.start(), match.end()):
            add(match.start(), match.end(), "1'b0" if match.group() == "1'b1" else "1'b1")

    # Index one lower
    for match in re.finditer(r"\[(\d+)\]", code):
        value = int(match.group(1))
        if value > 0 and inside(spans, match.start(), match.end()):
            add(match.start(), match.end(), f"[{value - 1}]")

    # Dropped bitwise inversion
    for match in re.finditer(r"~(?![&|^])", code):
        if inside(spans, match.start(), match.end()):
            add(match.start(), match.end(), "")
    return found


def parse_ranges(specs):
    """Return {path: set of line numbers} from FILE:FIRST-LAST,LINE arguments."""
    ranges = {}
    for spec in specs:
        path, separator, listing = spec.rpartition(":")
        if not separator or not path:
            raise SystemExit(f"draw: --lines {spec}: expected FILE:FIRST-LAST,LINE")
        numbers = ranges.setdefault(path, set())
        for part in listing.split(","):
            first, _, last = part.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                raise SystemExit(f"draw: --lines {spec}: '{part}' is not a line or a range")
            numbers.update(range(int(first), int(last or first) + 1))
    return ranges


def candidates(paths, ranges=None):
    """Yield (path, line number, text, faults) for every line that can take a fault.

    A file named in ranges gives only the lines listed there.
    """
    ranges = ranges or {}
    for path in paths:
        in_block_comment = False
        for number, text in enumerate(Path(path).read_text().splitlines(), 1):
            line = text.strip()
            if in_block_comment:
                if "*/" in line:
                    in_block_comment = False
                continue
            if line.startswith("/*"):
                in_block_comment = "*/" not in line
                continue
            code = strip_comment(line)
            if not code or code.startswith("`") or DECLARATION.match(code):
                continue
            if SCOPE_ONLY.match(code) or PORT_CONNECTION.match(code):
                continue
            if RESET_BRANCH.match(code) or LINT_SINK.match(code):
                continue
            if path in ranges and number not in ranges[path]:
                continue
            found = faults(code)
            if found:
                yield path, number, text, found


def guess_class(code):
    """Guess control or datapath from the condition and the names on the line."""
    if re.match(r"^(if|else if|case|unique|priority)\b", code):
        return "control"
    target = re.split(r"<=|(?<![=!<>])=(?!=)", code, maxsplit=1)[0]
    target = re.sub(r"^assign\s+", "", target)
    return "datapath" if DATAPATH_NAMES.search(target) else "control"


def shuffled(items, source, count=None):
    """Shuffle items with shuf, deterministic for one random source."""
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as listing:
        listing.write("".join(f"{item}\n" for item in items))
    command = ["shuf", f"--random-source={source}", listing.name]
    if count is not None:
        command[1:1] = ["-n", str(count)]
    output = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    Path(listing.name).unlink()
    return output.splitlines()


def seed_source(seed, path):
    """Write a random source for shuf that depends only on the seed."""
    blocks = [hashlib.sha256(f"{seed}:{index}".encode()).digest() for index in range(4096)]
    path.write_bytes(b"".join(blocks))
    return path


def read_table(path):
    if not path.exists() or not path.read_text().strip():
        return []
    with path.open(newline="") as handle:
        reader = csv.DictReader(handle)
        if reader.fieldnames != COLUMNS:
            raise SystemExit(f"{path}: columns are {reader.fieldnames}, expected {COLUMNS}")
        return list(reader)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="+", help="RTL files to draw lines from")
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--control", type=int, default=0, help="control lines to draw")
    parser.add_argument("--datapath", type=int, default=0, help="datapath lines to draw")
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--random-source", help="file of random bytes for shuf")
    source.add_argument("--seed", help="word from which the random source is made")
    parser.add_argument("--lines", action="append", default=[], metavar="FILE:FIRST-LAST,LINE",
                        help="draw from these lines of FILE only; FILE must also be given")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, keep the table")
    args = parser.parse_args()

    table_path = Path(args.table)
    rows = read_table(table_path)
    taken = {(row["file"], row["line"]) for row in rows}
    if args.random_source:
        random_source = Path(args.random_source)
    else:
        Path("build/mutants").mkdir(parents=True, exist_ok=True)
        random_source = seed_source(args.seed, Path("build/mutants/random_source"))

    ranges = parse_ranges(args.lines)
    stray = sorted(set(ranges) - set(args.files))
    if stray:
        raise SystemExit(f"draw: --lines names files that are not drawn from: {' '.join(stray)}")

    # Draw lines
    pool = {}
    for path, number, text, found in candidates(args.files, ranges):
        if (path, str(number)) not in taken:
            pool[f"{path}:{number}"] = (path, number, text, found)
    print(f"draw: {len(pool)} lines can take a fault in {len(args.files)} files")
    wanted = {"control": args.control, "datapath": args.datapath}
    drawn = []
    for key in shuffled(sorted(pool), random_source):
        path, number, text, found = pool[key]
        kind = guess_class(strip_comment(text.strip()))
        if wanted[kind] > 0:
            wanted[kind] -= 1
            drawn.append((path, number, text, found, kind))
    if any(wanted.values()):
        print(f"draw: too few lines, still wanted {wanted}", file=sys.stderr)

    # Pick each line's fault
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for path, number, text, found, kind in drawn:
        choice = int(shuffled([str(index) for index in range(len(found))], random_source, 1)[0])
        old, new, start, end = found[choice]
        code = text.strip()
        offset = text.index(code)
        mutated = (text[: offset + start] + new + text[offset + end :]).strip()
        unit = Path(path).parts[1] if Path(path).parts[0] == "rtl" else ""
        new_rows.append(
            {
                "id": f"M{next_id:03d}",
                "unit": unit,
                "file": path,
                "line": str(number),
                "class": kind,
                "old": code,
                "new": mutated,
                "test": "",
                "enabled": "no",
            }
        )
        print(f"draw: M{next_id:03d} {path}:{number} {kind}: '{old}' -> '{new}'")
        next_id += 1

    if args.dry_run:
        return 0
    with table_path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + new_rows)
    print(f"draw: added {len(new_rows)} rows to {table_path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
