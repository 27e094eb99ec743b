#!/usr/bin/env python3
"""Merge identical modules of an RTLIL netlist."""

import re
import sys
from collections import defaultdict

CELL = re.compile(r"^(\s*cell )(\S+)( .*)$")
AUTO_NAME = re.compile(r'(?<![^\s"])\$[^\s"]*\$\d[^\s"]*')


def read_modules(lines):
    """Split the file into leading text and modules with their attributes."""
    head, modules, pending, current = [], [], [], None
    for line in lines:
        if current is not None:
            current["body"].append(line)
            if line == "end":
                modules.append(current)
                current = None
        elif line.startswith("attribute "):
            pending.append(line)
        elif line.startswith("module "):
            current = {"name": line.split()[1], "attributes": pending, "body": []}
            pending = []
        else:
            head.extend(pending + [line])
            pending = []
    return head, modules


def canonical(body):
    """Number the generated names by first use, because their counters are global."""
    numbers = {}

    def number(match):
        return "$n" + str(numbers.setdefault(match.group(0), len(numbers)))

    return [AUTO_NAME.sub(number, line) for line in body]


def rewrite(body, renamed):
    out = []
    for line in body:
        match = CELL.match(line)
        if match and match.group(2) in renamed:
            line = match.group(1) + renamed[match.group(2)] + match.group(3)
        out.append(line)
    return out


def merge(modules):
    """Map every module to the first module of the same body, leaves first."""
    renamed = {}
    bodies = {m["name"]: canonical(m["body"]) for m in modules}
    while True:
        first = {}
        merged = 0
        for module in modules:
            if module["name"] in renamed:
                continue
            key = "\n".join(rewrite(bodies[module["name"]], renamed))
            if key in first:
                renamed[module["name"]] = first[key]
                merged += 1
            else:
                first[key] = module["name"]
        if not merged:
            return renamed


def main():
    source, target = sys.argv[1:3]
    with open(source) as stream:
        head, modules = read_modules(stream.read().splitlines())
    renamed = merge(modules)

    # Give a module its plain name where every instance of it is now one module
    kept = [m for m in modules if m["name"] not in renamed]
    by_base = defaultdict(list)
    for module in kept:
        if "$" in module["name"]:
            by_base[module["name"].split("$")[0]].append(module["name"])
    names = {m["name"] for m in modules}
    plain = {}
    for base, group in by_base.items():
        if len(group) == 1 and base not in names:
            plain[group[0]] = base
    final = {old: plain.get(new, new) for old, new in renamed.items()}
    final.update(plain)

    with open(target, "w") as stream:
        for line in head:
            stream.write(line + "\n")
        for module in kept:
            name = final.get(module["name"], module["name"])
            for line in module["attributes"]:
                stream.write(line + "\n")
            stream.write(f"module {name}\n")
            for line in rewrite(module["body"], final):
                stream.write(line + "\n")

    # Report the merge per module name
    counts = defaultdict(lambda: [0, 0])
    for module in modules:
        base = module["name"].split("$")[0]
        counts[base][0] += 1
        counts[base][1] += module["name"] not in renamed
    print(f"merge_modules: {len(modules)} modules, {len(kept)} after merging")
    for base, (before, after) in sorted(counts.items()):
        if before > 1:
            print(f"merge_modules: {base} {before} -> {after}")


if __name__ == "__main__":
    main()
