#!/usr/bin/env python3
"""Compile one C++ file of a mutant bench, or reuse the unchanged tree's object."""

import os
import re
import shutil
import sys
from pathlib import Path


def same_file(first, second):
    return second.is_file() and first.read_bytes() == second.read_bytes()


def local_includes(path, found):
    """Add every file of this folder that the file includes, at any depth."""
    for name in re.findall(r'^\s*#\s*include\s+"([^"/]+)"', path.read_text(errors="replace"), re.M):
        included = Path(name)
        if included.is_file() and included not in found:
            found.add(included)
            local_includes(included, found)
    return found


def reusable(source, target, base):
    """The unchanged tree's object fits when its source, every header and
    every file that it includes match, as in a bench of one file that
    includes all the others."""
    object_file = base / target.name
    if not object_file.is_file() or not (base / source.name).is_file():
        return None
    if object_file.stat().st_mtime < (base / source.name).stat().st_mtime:
        return None
    inputs = {source} | set(Path(".").glob("*.h")) | local_includes(source, set())
    if not all(same_file(path, base / path.name) for path in inputs):
        return None
    return object_file


def main():
    command = sys.argv[1:]
    tree = Path(os.environ["KRK_MUTANT_TREE"]).resolve()
    root = Path(os.environ["KRK_MUTANT_ROOT"]).resolve()
    if not Path.cwd().resolve().is_relative_to(tree):
        os.execvp(command[0], command)
    base = root / Path.cwd().resolve().relative_to(tree)

    # Find the source and the object of a plain compile, anything else runs
    sources = [Path(a) for a in command if a.endswith(".cpp")]
    if "-c" in command and len(sources) == 1:
        source = sources[0]
        target = Path(command[command.index("-o") + 1]) if "-o" in command else Path(source.name).with_suffix(".o")
        found = None
        if source.parent == Path("."):
            found = reusable(source, target, base)

        # Take a Verilator runtime object as it is, because the model makefile
        # compiles it with the flags of the unchanged tree and no generated file
        elif source.is_absolute() and not source.resolve().is_relative_to(tree):
            candidate = base / target.name
            if candidate.is_file() and candidate.stat().st_mtime >= source.stat().st_mtime:
                found = candidate
        if found:
            shutil.copyfile(found, target)
            dependencies = found.with_suffix(".d")
            if dependencies.is_file():
                shutil.copyfile(dependencies, target.with_suffix(".d"))
            return 0
    os.execvp(command[0], command)


if __name__ == "__main__":
    sys.exit(main())
