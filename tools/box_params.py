#!/usr/bin/env python3
"""Black-box instances of gatesyn netlists built unit by unit.

gatesyn writes a black box with the parameters of its instance, which
neither the router nor eqcheck reads. "strip" checks that they are those of
a unit as built and drops them. Where one module is a box with several sets
of parameters, the reference names each set module__hash and lists them in
its .boxes file; the instance then takes that name, as in the reference.
"join" writes the unit netlists into one file, each unit under the name
that the boxes files give its module and parameters.
"""

import argparse
import re
import sys

INSTANCE = re.compile(r"^(\s*)([A-Za-z_][A-Za-z0-9_$]*) #\((.*)\) (\S+\s+\()$")
ASSIGNMENT = re.compile(r"\.([A-Za-z_][A-Za-z0-9_]*)\(([^()]*)\)")
BOX_NAME = re.compile(r"^//\s*(\S+__[0-9a-f]+):\s*([A-Za-z_][A-Za-z0-9_$]*) #\((.*)\)\s*$")


def value(text):
    """Integer of a Verilog number such as 4, 1'b0 or 32'h00000004."""
    match = re.fullmatch(r"(?:\d+)?'s?([bdho])([0-9a-fA-F_]+)", text.strip())
    if match:
        return int(match.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(1)])
    return int(text)


def parse_params(text):
    """Parameters NAME=VALUE,... as a dict of integers."""
    return {name: int(number) for name, number in (p.split("=") for p in text.split(",") if p)}


def read_box_names(paths):
    """(module, sorted parameters) -> module__hash, from the comments of .boxes files."""
    names = {}
    for path in paths:
        with open(path) as boxes:
            for line in boxes:
                match = BOX_NAME.match(line.strip())
                if not match:
                    continue
                name, module, params = match.groups()
                key = (module, tuple(sorted((n, value(v)) for n, v in ASSIGNMENT.findall(params))))
                if names.get(key, name) != name:
                    raise ValueError(f"{path}: {module} with one set of parameters has two names")
                names[key] = name
    return names


def strip(args):
    expected = {}
    for box in args.box:
        module, _, params = box.partition(":")
        expected.setdefault(module, []).append(parse_params(params))
    names = read_box_names(args.boxes)

    lines = []
    dropped = 0
    renamed = 0
    with open(args.netlist) as netlist:
        for number, line in enumerate(netlist, 1):
            match = INSTANCE.match(line.rstrip("\n"))
            if match:
                indent, module, params, rest = match.groups()
                if module not in expected:
                    print(f"box_params: {args.netlist}:{number}: parameters on {module}, which is no unit", file=sys.stderr)
                    return 1
                given = {name: value(text) for name, text in ASSIGNMENT.findall(params)}
                if given not in expected[module]:
                    print(
                        f"box_params: {args.netlist}:{number}: {module} has {given}, "
                        f"the units were built with {expected[module]}",
                        file=sys.stderr,
                    )
                    return 1
                name = names.get((module, tuple(sorted(given.items()))), module)
                renamed += name != module
                line = f"{indent}{name} {rest}\n"
                dropped += 1
            lines.append(line)
    with open(args.output, "w") as output:
        output.writelines(lines)
    print(f"box_params: {args.netlist}: parameters dropped from {dropped} black-box instances, all as built, {renamed} renamed by parameters")
    return 0


def join(args):
    names = read_box_names(args.boxes)
    with open(args.output, "w") as output:
        for unit in args.unit:
            path, top, params = unit.split(":", 2)
            key = (top, tuple(sorted(parse_params(params).items())))
            name = names.get(key, top)
            header = re.compile(rf"^module {re.escape(top)}\(")
            found = 0
            with open(path) as netlist:
                for line in netlist:
                    if header.match(line):
                        line = f"module {name}(" + line[header.match(line).end():]
                        found += 1
                    output.write(line)
            if found != 1:
                print(f"box_params: {path}: {found} definitions of {top}", file=sys.stderr)
                return 1
            print(f"box_params: {path}: {top} joined as {name}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    modes = parser.add_subparsers(dest="mode", required=True)
    strip_mode = modes.add_parser("strip")
    strip_mode.add_argument("netlist")
    strip_mode.add_argument("output")
    strip_mode.add_argument("--box", action="append", default=[], help="MODULE:NAME=VALUE,... as a unit was built")
    strip_mode.add_argument("--boxes", action="append", default=[], help=".boxes file of the unit's reference")
    join_mode = modes.add_parser("join")
    join_mode.add_argument("output")
    join_mode.add_argument("--unit", action="append", default=[], help="NETLIST:TOP:NAME=VALUE,...")
    join_mode.add_argument("--boxes", action="append", default=[], help=".boxes files of all references")
    args = parser.parse_args()
    try:
        return {"strip": strip, "join": join}[args.mode](args)
    except ValueError as error:
        print(f"box_params: {error}", file=sys.stderr)
        return 1


if __name__ == "__main__":
    sys.exit(main())
