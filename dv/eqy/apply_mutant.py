#!/usr/bin/env python3
"""Write one mutant of dv/mutants.tsv as a changed copy of its file in a folder."""

import argparse
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("id")
    parser.add_argument("output")
    args = parser.parse_args()

    # Skip comment lines, then read the header and the rows
    lines = [line for line in Path(args.table).read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    columns = lines[0].split("\t")
    rows = {}
    for line in lines[1:]:
        fields = line.split("\t") + [""] * len(columns)
        rows[fields[0]] = dict(zip(columns, fields))
    if args.id not in rows:
        sys.exit(f"FAIL no mutant {args.id} in {args.table}")
    row = rows[args.id]

    # Find the line by its text, nearest its recorded number
    source = Path(row["file"]).read_text().splitlines(keepends=True)
    matches = [n for n, text in enumerate(source) if text.strip() == row["old"]]
    if not matches:
        sys.exit(f"FAIL line of {args.id} not found in {row['file']}")
    number = min(matches, key=lambda n: abs(n + 1 - int(row["line"])))
    indent = source[number][: len(source[number]) - len(source[number].lstrip())]
    source[number] = indent + row["new"] + "\n"

    output = Path(args.output) / Path(row["file"]).name
    output.parent.mkdir(parents=True, exist_ok=True)
    output.write_text("".join(source))
    print(f"{args.id}: {row['file']}:{number + 1} {row['old']!r} -> {row['new']!r}")


if __name__ == "__main__":
    main()
