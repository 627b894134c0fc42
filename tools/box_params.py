#!/usr/bin/env python3
"""Parameters of black-box instances in a gatesyn netlist.

gatesyn writes a black box with the parameters of its instance, which
neither the router nor eqcheck reads. This script checks that they are the
parameters the unit was built with and drops them.
"""

import argparse
import re
import sys

INSTANCE = re.compile(r"^(\s*)([A-Za-z_][A-Za-z0-9_$]*) #\((.*)\) (\S+\s+\()$")
ASSIGNMENT = re.compile(r"\.([A-Za-z_][A-Za-z0-9_]*)\(([^()]*)\)")


def value(text):
    """Integer of a Verilog number such as 4, 1'b0 or 32'h00000004."""
    match = re.fullmatch(r"(?:\d+)?'s?([bdho])([0-9a-fA-F_]+)", text.strip())
    if match:
        return int(match.group(2).replace("_", ""), {"b": 2, "d": 10, "h": 16, "o": 8}[match.group(1)])
    return int(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--box", action="append", default=[], help="MODULE:NAME=VALUE,... as the unit was built")
    args = parser.parse_args()
    expected = {}
    for box in args.box:
        module, _, params = box.partition(":")
        expected[module] = {name: int(number) for name, number in (p.split("=") for p in params.split(",") if p)}

    lines = []
    dropped = 0
    with open(args.netlist) as netlist:
        for number, line in enumerate(netlist, 1):
            match = INSTANCE.match(line.rstrip("\n"))
            if match:
                indent, module, params, rest = match.groups()
                if module not in expected:
                    print(f"box_params: {args.netlist}:{number}: parameters on {module}, which is no unit", file=sys.stderr)
                    return 1
                given = {name: value(text) for name, text in ASSIGNMENT.findall(params)}
                for name, number_given in given.items():
                    if expected[module].get(name) != number_given:
                        print(
                            f"box_params: {args.netlist}:{number}: {module} has {name}={number_given}, "
                            f"the unit was built with {expected[module].get(name)}",
                            file=sys.stderr,
                        )
                        return 1
                line = f"{indent}{module} {rest}\n"
                dropped += 1
            lines.append(line)
    with open(args.output, "w") as output:
        output.writelines(lines)
    print(f"box_params: {args.netlist}: parameters dropped from {dropped} black-box instances, all as built")
    return 0


if __name__ == "__main__":
    sys.exit(main())
