#!/usr/bin/env python3
"""Prefix the modules below a unit netlist's top with the unit name."""

import argparse
import re
import sys


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--top", required=True)
    parser.add_argument("--rename-top", help="new name of the top, for a unit behind a port wrapper")
    args = parser.parse_args()

    with open(args.netlist, encoding="utf-8") as handle:
        lines = handle.readlines()

    # Collect the modules the netlist defines
    identifier = r"(\\\S+|[A-Za-z_][\w$]*)"
    names = set()
    for line in lines:
        match = re.match(r"module\s+" + identifier, line)
        if match:
            names.add(match.group(1))
    if args.top not in names:
        print(f"FAIL prefix_modules: {args.netlist} does not define {args.top}")
        return 1
    names.discard(args.top)

    def renamed(name: str) -> str:
        if name == args.top:
            return args.rename_top
        if name.startswith("\\"):
            return f"\\{args.top}__{name[1:]}"
        return f"{args.top}__{name}"

    # Rename each definition and each instance of a module below the top.
    # Kept modules such as a common FIFO would otherwise clash with the RTL
    # modules of the same name elsewhere in the chip.
    pattern = re.compile(r"^(module\s+|\s+)" + identifier)
    if args.rename_top:
        names.add(args.top)
    output = []
    for line in lines:
        match = pattern.match(line)
        if match and match.group(2) in names:
            line = match.group(1) + renamed(match.group(2)) + line[match.end():]
        output.append(line)

    with open(args.output, "w", encoding="utf-8") as handle:
        handle.writelines(output)
    print(f"{args.top}: {len(names)} modules renamed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
