#!/usr/bin/env python3
"""Mutation testing of the RTL units."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

UNIT_DIRS = ["rtl/readout", "rtl/control", "rtl/host", "rtl/link"]
COLUMNS = ["id", "file", "line", "unit", "class", "old", "new", "test", "waiver"]
MAX_WAIVERS = 2

# A line that fails a test, after an optional simulation time in brackets
ERROR_LINE = re.compile(r"^(\[ *[0-9]+\] )?(%Error|FAIL)")

# Build every mutant bench at -O0. A mutant's run stops at its first error
# line and most take seconds, while -Os tripled the build of the benches
# that make test optimizes for their long runs. The top-level model reuses
# the unchanged tree's objects and compiles only the files that the fault
# changes.
MUTANT_BUILD = ["KRK_SIM_OPT_LONG=-O0", "TOP_TB_OPT_FAST=-O0"]

# The test's own time-out bounds the run. Allow this much more for building a
# bench, because on a loaded machine a build can take longer than the test.
BUILD_LIMIT = 3600

# Files whose name matches a pattern belong to that unit, otherwise the unit
# is the file name without krk_ and .sv
UNIT_OF_FILE = [
    (r"krk_(seq_.*|sequencer|barrier)$", "sequencer"),
    (r"krk_event_queue.*", "event_queue"),
    (r"krk_(router.*|wait_unit|parity_unit)$", "router"),
    (r"krk_(nco.*|mixer|sincos.*)$", "nco_mixer"),
    (r"krk_integrator.*", "integrator"),
    (r"krk_discriminator.*", "discriminator"),
    (r"krk_(link.*|crc16)$", "link"),
    (r"krk_timebase.*", "timebase"),
    (r"krk_(host|global_regs|error_collector|dma.*|capture.*|record.*|irq.*)$", "host"),
]

# Fault operators in a fixed order: name, pattern, replacement
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![->=])>(?![>=])", ">="),
    ("add_to_sub", r"(?<![+])\+(?![+:=])", "-"),
    ("sub_to_add", r"(?<![-])-(?![-:>=])", "+"),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("bitand_to_bitor", r"(?<![&])&(?![&=])", "|"),
    ("bitor_to_bitand", r"(?<![|])\|(?![|=-])", "&"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("index_plus_one", r"\[(\d+)\]", None),
    ("invert_condition", r"\bif \((.*)\)", None),
]

# Control logic is any line inside always_ff or always_comb that names state,
# next state, a valid, ready or enable, that is a case item, or that is the
# condition of an if or a case. Every other line is datapath.
CONTROL_NAME = re.compile(r"\w*(state|valid|ready|enable)\w*|\b(\w+_)?en(_\w+)?\b")
CONTROL_LINE = re.compile(r"^\s*([\w'.]+(\s*,\s*[\w'.]+)*\s*:(?!:)|(end )?(else )?if \(|(unique )?case\b)")
KEYWORDS = {"assign", "return", "if", "else", "case", "for", "begin", "end", "default"}
DECLARATION = re.compile(r"^\s*(\w+)(::\w+)?\s*(\[[^\]]*\]\s*)*\s\w+\s*(\[[^\]]*\]\s*)*[;,=]")
SKIP_LINE = re.compile(
    r"^\s*($|//|`|(end|begin|else|case|unique|endcase|default)\b\s*[:;]?\s*$|"
    r"(logic|localparam|parameter|input|output|module|import|typedef|function|"
    r"task|end\w+|assert|cover|assume|for|genvar)\b)"
)


def unit_of(path):
    stem = Path(path).stem
    for pattern, unit in UNIT_OF_FILE:
        if re.fullmatch(pattern, stem):
            return unit
    return stem.removeprefix("krk_")


def read_table(path):
    header, rows = [], []
    for text in path.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            header.append(text)
        elif text.startswith("id\t"):
            continue
        else:
            fields = text.split("\t") + [""] * len(COLUMNS)
            rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def write_table(path, header, rows):
    lines = header + ["\t".join(COLUMNS)]
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def classify(lines):
    """Yield (line number, text, class) for each line that can be mutated."""
    depth, in_block, macro_depth = 0, False, 0
    for number, text in enumerate(lines, 1):
        code = text.split("//")[0]

        # Skip assertion and other macro calls, including their continuation lines
        if macro_depth > 0 or re.match(r"^\s*`\w+\s*\(", code):
            macro_depth += code.count("(") - code.count(")")
            continue
        if re.search(r"\balways_(ff|comb)\b", code):
            in_block, depth = True, 0
        if in_block:
            depth += len(re.findall(r"\bbegin\b", code))
            depth -= len(re.findall(r"\bend\b", code))
        declaration = DECLARATION.match(code)
        if declaration and declaration.group(1) in KEYWORDS:
            declaration = None
        if (not SKIP_LINE.match(code) and not declaration and "rst_n" not in code
                and applicable(code)):
            control = in_block and (CONTROL_NAME.search(code) or CONTROL_LINE.match(code))
            yield number, text, "control" if control else "data"
        if in_block and depth <= 0 and (";" in code or re.search(r"\bend\b", code)):
            in_block = False


def sites(operator, code):
    """Matches of an operator, leaving out widths and indices in brackets."""
    name, pattern, _ = operator
    depth, inside = 0, []
    for character in code:
        depth += (character == "[") - (character == "]")
        inside.append(depth > 0)
    return [m for m in re.finditer(pattern, code)
            if name == "index_plus_one" or not inside[m.start()]]


def applicable(code):
    return [op for op in OPERATORS if sites(op, code)]


def mutate(text, seed):
    """Return the line with one fault applied, chosen from the seed."""
    indent = text[: len(text) - len(text.lstrip())]
    code = text.strip()
    operators = applicable(code.split("//")[0])
    digest = int(hashlib.sha256((seed + code).encode()).hexdigest(), 16)
    name, pattern, replacement = operator = operators[digest % len(operators)]
    matches = sites(operator, code)
    match = matches[(digest >> 8) % len(matches)]
    if name == "index_plus_one":
        replacement = f"[{int(match.group(1)) + 1}]"
    elif name == "invert_condition":
        replacement = f"if (!({match.group(1)}))"
    return indent + code[: match.start()] + replacement + code[match.end() :]


def random_source(seed, path, size=1 << 20):
    """Write a byte stream for shuf that depends only on the seed phrase."""
    blocks = (hashlib.sha256(f"{seed}{n}".encode()).digest() for n in range(size // 32))
    path.write_bytes(b"".join(blocks))


def shuffled(items, source):
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


def changed_lines(root, revision):
    """The file:line keys of RTL lines added or changed since a revision."""
    diff = subprocess.run(["git", "-C", str(root), "diff", "-U0", revision, "--", *UNIT_DIRS],
                          capture_output=True, text=True, check=True).stdout
    keys, file = set(), None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            file = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and file:
            added = re.search(r"\+(\d+)(?:,(\d+))?", line)
            first, count = int(added.group(1)), int(added.group(2) or 1)
            keys.update(f"{file}:{n}" for n in range(first, first + count))
    return keys


def candidate_lines(root, modules, taken, only=None):
    """Map each module to its mutable lines by class, as file:line keys."""
    lines, texts = {}, {}
    for folder in UNIT_DIRS:
        for path in sorted((root / folder).glob("*.sv")):
            if path.stem.endswith("_pkg"):
                continue
            if modules and not any(fnmatch.fnmatch(path.stem, m) for m in modules):
                continue
            relative = str(path.relative_to(root))
            found = lines.setdefault(path.stem, {"control": [], "data": []})
            for number, text, kind in classify(path.read_text().splitlines()):
                key = f"{relative}:{number}"
                if (relative, text.strip()) not in taken and (only is None or key in only):
                    found[kind].append(key)
                    texts[key] = text
    return lines, texts


def pick_lines(lines, count, per_module, source):
    """Pick (key, class) pairs, half of them from control lines."""
    pool = {kind: [k for found in lines.values() for k in found[kind]] for kind in ("control", "data")}
    if not per_module:
        half = count // 2
        return ([(k, "control") for k in shuffled(pool["control"], source)[:half]] +
                [(k, "data") for k in shuffled(pool["data"], source)[: count - half]])

    # Give each module its share of each class, then fill what a module
    # lacks from the other modules' lines of that class
    quota = {"control": per_module // 2, "data": per_module - per_module // 2}
    picks, missing = [], {"control": 0, "data": 0}
    for module, found in lines.items():
        for kind in ("control", "data"):
            chosen = shuffled(found[kind], source)[: quota[kind]]
            picks += [(k, kind) for k in chosen]
            missing[kind] += quota[kind] - len(chosen)
    for kind, other in (("control", "data"), ("data", "control")):
        chosen = {k for k, _ in picks}
        spare = shuffled([k for k in pool[kind] if k not in chosen], source)
        picks += [(k, kind) for k in spare[: missing[kind]]]
        missing[other] += max(0, missing[kind] - len(spare))
        missing[kind] = 0
    return picks


def draw(args):
    root = Path(args.root)
    seed = (root / args.seed_file).read_text().strip()
    table = root / args.table
    header, rows = read_table(table)
    taken = {(row["file"], row["old"].strip()) for row in rows}

    # List candidate lines by module and class
    modules = args.modules.split() if args.modules else []
    only = changed_lines(root, args.changed_since) if args.changed_since else None
    lines, texts = candidate_lines(root, modules, taken, only)
    for module in modules:
        if not any(fnmatch.fnmatch(stem, module) for stem in lines):
            print(f"draw: no file matches {module}")
            return 1
    for module, found in lines.items():
        if modules:
            print(f"draw: {module} has {len(found['control'])} control and "
                  f"{len(found['data'])} data lines")
    empty = [module for module, found in lines.items() if not found["control"] + found["data"]]
    for module in empty:
        print(f"draw: {module} has no line that an operator applies to, so it gets no row")
        del lines[module]

    # Shuffle with a random source derived from the seed phrase
    source = root / "build" / "mutants" / "random-source"
    source.parent.mkdir(parents=True, exist_ok=True)
    random_source(seed, source)
    picks = pick_lines(lines, args.count, args.per_module if modules else 0, source)

    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for key, kind in picks:
        file, line = key.rsplit(":", 1)
        text = texts[key]
        row = dict(id=f"M{next_id:03d}", file=file, line=line, unit=unit_of(file),
                   **{"class": kind}, old=text.strip(), new=mutate(text, seed).strip(),
                   test="", waiver="")
        rows.append(row)
        next_id += 1
        print(f"draw: {row['id']} {file}:{line} {kind}: {row['new']}")
    write_table(table, header, rows)
    print(f"draw: {len(picks)} rows added to {args.table}")
    return 0


def copy_tree(root, target):
    if target.exists():
        shutil.rmtree(target)
    ignore = shutil.ignore_patterns("build", ".git", "__pycache__")
    shutil.copytree(root, target, ignore=ignore)


def make_command(tree, targets, jobs=1, variables=()):
    """A make call in a tree, outside the jobserver of the calling make."""
    return ["make", "--no-print-directory", "-k", f"-j{jobs}", "-C", str(tree), *targets,
            *variables]


def make_environment():
    environment = dict(os.environ)
    environment.pop("MAKEFLAGS", None)
    environment.pop("MFLAGS", None)
    return environment


def job_count(requested):
    """The --jobs value, else the -j of the calling make, else every core."""
    if requested > 0:
        return requested
    match = re.search(r"(?:^|\s)-j(\d*)", os.environ.get("MAKEFLAGS", ""))
    if match and match.group(1):
        return int(match.group(1))
    return os.cpu_count() or 1


def verdict_of(tree, test):
    """PASS, FAIL, NOBUILD or TIMEOUT from a test's result file."""
    result = tree / "build" / "tests" / test / "result"
    if not result.exists():
        return "NOBUILD"
    verdict = result.read_text().strip()
    if verdict.startswith("FAIL timeout"):
        return "TIMEOUT"
    if verdict.startswith("FAIL build failed"):
        return "NOBUILD"
    return "PASS" if verdict == "PASS" else "FAIL"


def wait_measured(process, limit=None):
    """Wait for a process and return its exit status and the CPU seconds of it
    and its children. A process still running at the limit is killed and
    its status is None."""
    timer = None
    expired = threading.Event()
    if limit is not None:
        def expire():
            expired.set()
            process.kill()
        timer = threading.Timer(limit, expire)
        timer.start()
    try:
        _, status, usage = os.wait4(process.pid, 0)
    finally:
        if timer:
            timer.cancel()
    process.returncode = os.waitstatus_to_exitcode(status)
    cpu = usage.ru_utime + usage.ru_stime
    return (None if expired.is_set() else process.returncode), cpu


def run_measured(command, log, limit, environment=None):
    """Run a command into a log and return its exit status (None after the
    time limit) and its CPU seconds."""
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as output:
        process = subprocess.Popen(command, stdout=output, stderr=subprocess.STDOUT,
                                   env=environment or make_environment())
        return wait_measured(process, limit)


def run_make(command, log, limit, environment=None):
    status, _ = run_measured(command, log, limit, environment)
    return status is not None


def newest_source(root):
    """The latest change time of any file of the tree outside build and .git."""
    newest = 0.0
    for folder, folders, files in os.walk(root):
        if Path(folder) == root:
            folders[:] = [f for f in folders if f not in ("build", ".git")]
        for name in files:
            newest = max(newest, os.stat(os.path.join(folder, name)).st_mtime)
    return newest


def passes_from_make_test(root, tests, timeout):
    """The tests whose last run, by make test, passed with the command that
    the baseline would give them, within the mutant time-out, after every
    change to the tree and to the bench. Their verdict stands without a
    second run."""
    newest = newest_source(root)
    candidates = []
    for test in tests:
        folder = root / "build" / "tests" / test
        try:
            verdict = (folder / "result").read_text().strip()
            saved = (folder / "command").read_text().splitlines()
            wall = float((folder / "run.time").read_text().split()[5])
            finished = (folder / "result").stat().st_mtime
        except (OSError, IndexError, ValueError):
            continue
        if verdict == "PASS" and wall < timeout and finished > newest:
            candidates.append((test, saved, finished))
    if not candidates:
        return set()

    # Compare each saved command with the one make would run now
    targets = [f"build/tests/{test}/result" for test, _, _ in candidates]
    command = ["make", "--no-print-directory", "-n", "-C", str(root), *targets,
               f"TEST_TIMEOUT={timeout}"]
    plan = subprocess.run(command, capture_output=True, text=True, env=make_environment()).stdout
    expected = {}
    for line in plan.splitlines():
        words = shlex.split(line)
        if "scripts/run-test.sh" in words:
            start = words.index("scripts/run-test.sh")
            expected[words[start + 1]] = words[start + 4 :]
    reused = set()
    for test, saved, finished in candidates:
        if expected.get(test) != saved:
            continue
        bench = Path(root / expected[test][0])
        if bench.is_file() and bench.stat().st_mtime > finished:
            continue
        reused.add(test)
    return reused


def run_baseline(root, tests, timeout, jobs):
    """Run every catching test on the unchanged tree in one make, which reuses
    the benches that make test has built. A pass that make test left from the
    same tree, bench and command is taken as it is."""
    if not tests:
        return {}
    reused = passes_from_make_test(root, tests, timeout)
    verdicts = {test: "PASS" for test in reused}
    tests = [test for test in tests if test not in reused]
    print(f"mutants: baseline takes {len(reused)} passes from make test and runs {len(tests)} tests",
          flush=True)
    if not tests:
        return verdicts
    for test in tests:
        (root / "build" / "tests" / test / "result").unlink(missing_ok=True)
    targets = [f"build/tests/{test}/result" for test in tests]
    command = make_command(root, targets, jobs, [f"TEST_TIMEOUT={timeout}"])
    status, cpu = run_measured(command, root / "build" / "mutant-baseline.log", timeout + BUILD_LIMIT)
    print(f"mutants: baseline used {cpu:.0f} CPU seconds", flush=True)
    verdicts.update({test: verdict_of(root, test) if status is not None else "TIMEOUT" for test in tests})
    return verdicts


def test_prerequisites(tree, test, variables, environment):
    """The files that a test's result is made from, read from make's database.

    The database is printed for a goal that has no rule, because make -q
    still runs the recipe lines marked with + for an out-of-date goal.
    """
    target = f"build/tests/{test}/result"
    command = ["make", "--no-print-directory", "-p", "-q", "-C", str(tree), "krk-no-such-goal",
               *variables]
    database = subprocess.run(command, capture_output=True, text=True, env=environment).stdout
    for line in database.splitlines():
        if line.startswith(f"{target}:"):
            return [name for name in line.split(":", 1)[1].split() if name != "FORCE"]
    return None


def test_command(tree, test, variables, environment):
    """The command that make would run for a built test, from scripts/run-test.sh on."""
    target = f"build/tests/{test}/result"
    command = ["make", "--no-print-directory", "-n", "-C", str(tree), target, *variables]
    plan = subprocess.run(command, capture_output=True, text=True, env=environment).stdout
    for line in plan.splitlines():
        words = shlex.split(line)
        if "scripts/run-test.sh" in words:
            start = words.index("scripts/run-test.sh")
            return words[start + 4 :]
    return None


def run_until_failure(tree, test, command, timeout):
    """Run a test and stop it at its first error line, which already decides
    the verdict as scripts/run-test.sh judges it."""
    folder = tree / "build" / "tests" / test
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "result").unlink(missing_ok=True)
    deadline = time.monotonic() + timeout
    failed = passed = timed_out = False
    with open(folder / "run.log", "w") as log:
        process = subprocess.Popen(command, cwd=tree, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True, errors="replace",
                                   start_new_session=True)

        # Stop the run at the deadline from a timer, since a hung model prints nothing
        def stop():
            try:
                os.killpg(process.pid, 9)
            except ProcessLookupError:
                pass

        def expire():
            nonlocal timed_out
            timed_out = True
            stop()

        timer = threading.Timer(max(deadline - time.monotonic(), 0), expire)
        timer.start()
        try:
            for line in process.stdout:
                log.write(line)
                if ERROR_LINE.match(line):
                    failed = True
                    break
                passed = passed or line.startswith("PASS")
        finally:
            if failed:
                stop()

            # Reap the run itself, which gives its CPU time with its children's
            _, wait_status, usage = os.wait4(process.pid, 0)
            timer.cancel()
            process.returncode = status = os.waitstatus_to_exitcode(wait_status)
            cpu = usage.ru_utime + usage.ru_stime
    if failed:
        verdict = "FAIL error line in log (run stopped there)"
    elif timed_out:
        verdict = f"FAIL timeout after {timeout} s"
    elif status != 0:
        verdict = f"FAIL exit status {status}"
    else:
        verdict = "PASS" if passed else "FAIL no PASS line"
    (folder / "result").write_text(verdict + "\n")
    return verdict, cpu


def seed_objects(root, tree, prerequisites):
    """Give the mutant tree the unchanged tree's testbench and Verilator runtime
    objects, such as those of the top-level harness, with their times, so that
    make compiles only what the fault reaches. The verilated models are left
    out, because their sources change."""
    for name in prerequisites:
        parts = Path(name).parts
        if len(parts) < 3 or parts[0] != "build" or parts[1] == "tests":
            continue
        folder = root / "build" / parts[1]
        target = tree / "build" / parts[1]
        if (folder / "obj").is_dir() and not (target / "obj").exists():
            shutil.copytree(folder / "obj", target / "obj")
        for runtime in folder.glob("*/verilated*.[od]"):
            copy = target / runtime.relative_to(folder)
            if not copy.exists():
                copy.parent.mkdir(parents=True, exist_ok=True)
                shutil.copy2(runtime, copy)


def run_test(root, tree, test, timeout, runtime):
    """Run one test in a mutant's tree and return PASS, FAIL, NOBUILD or TIMEOUT,
    with the CPU seconds of the build and of the run.

    The bench is built as make test builds it and links the Verilator runtime
    of the unchanged tree. The run then stops at the first error line.
    """
    variables = [f"TEST_TIMEOUT={timeout}", f"KRK_RUNTIME={runtime}", *MUTANT_BUILD]

    # Most verilated C++ files of a mutant equal those of the unchanged bench,
    # so their objects are copied from it rather than compiled again
    environment = make_environment()
    environment["OBJCACHE"] = f"{sys.executable} {root / 'scripts' / 'mutant_compile.py'}"
    environment["KRK_MUTANT_TREE"] = str(tree)
    environment["KRK_MUTANT_ROOT"] = str(root)

    # Build the bench alone
    prerequisites = test_prerequisites(tree, test, variables, environment)
    if prerequisites is None:
        return "NOBUILD", 0.0, 0.0
    seed_objects(root, tree, prerequisites)
    log = tree / "build" / f"mutant-{test}.log"
    command = make_command(tree, prerequisites, 1, variables)
    status, build_cpu = run_measured(command, log, BUILD_LIMIT, environment)
    if status is None:
        return "TIMEOUT", build_cpu, 0.0
    if status != 0:
        return "NOBUILD", build_cpu, 0.0

    # Run the test with the command and time-out that make would give it
    run = test_command(tree, test, variables, environment)
    if not run:
        return "NOBUILD", build_cpu, 0.0
    verdict, run_cpu = run_until_failure(tree, test, run, timeout)
    with open(log, "a") as output:
        output.write(f"{verdict} {test}\n")
    if verdict.startswith("FAIL timeout"):
        return "TIMEOUT", build_cpu, run_cpu
    return ("PASS" if verdict == "PASS" else "FAIL"), build_cpu, run_cpu


def run_mutant(root, row, timeout, runtime):
    tree = root / "build" / "mutants" / row["id"]
    copy_tree(root, tree)
    path = tree / row["file"]
    if not path.exists():
        return "GONE", 0.0, 0.0
    lines = path.read_text().splitlines(keepends=True)

    # Find the line by its text, at its recorded number if it is still there
    matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return "GONE", 0.0, 0.0
    number = min(matches, key=lambda n: abs(n + 1 - int(row["line"])))
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    verdict, build_cpu, run_cpu = run_test(root, tree, row["test"], timeout, runtime)
    return {"FAIL": "KILLED", "PASS": "SURVIVED"}.get(verdict, verdict), build_cpu, run_cpu


def prove_equivalent(root, row):
    """Run the row's eqy proof, if it has one, and tell whether it passed."""
    if not (root / "dv" / "eqy" / f"{row['id']}.eqy").exists():
        return False
    command = make_command(root, ["mutant-equiv"], 1, [f"ID={row['id']}", "EQY_JOBS=1"])
    log = root / "build" / "mutants" / f"{row['id']}-eqy.log"
    return run_make(command, log, BUILD_LIMIT) and "PASS mutant-equiv" in log.read_text()


def read_durations(path):
    if not path.exists():
        return {}
    return {key: float(value) for key, value in
            (line.split("\t") for line in path.read_text().splitlines() if "\t" in line)}


def run(args):
    root = Path(args.root).resolve()
    _, rows = read_table(root / args.table)
    waivers = [r for r in rows
               if r["waiver"] and not (root / "dv" / "eqy" / f"{r['id']}.eqy").exists()]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if not rows:
        print("mutants: no row to run")
        print("0 passed, 1 failed")
        return 1
    started = time.monotonic()

    # Build the shared Verilator runtime once, before any tree links it
    jobs = job_count(args.jobs)
    runtime = root / "build" / "sim-runtime"
    print(f"mutants: {len(rows)} rows on {jobs} jobs", flush=True)
    if not run_make(make_command(root, ["sim-runtime"], jobs), root / "build" / "mutant-runtime.log",
                    BUILD_LIMIT):
        print("mutants: the Verilator runtime did not build in time")

    # Check the catching tests on the unchanged tree first, because a mutant
    # of a test that fails unchanged proves nothing
    tests = sorted({r["test"] for r in rows if r["test"]})
    begin = time.monotonic()
    baseline = run_baseline(root, tests, args.timeout, jobs)
    for test in tests:
        print(f"{baseline[test]} baseline {test}", flush=True)
    print(f"mutants: baseline took {time.monotonic() - begin:.0f} s", flush=True)

    # Start the mutants that took longest in the last run first, so that no
    # slot idles at the end
    durations_file = root / "build" / "mutants" / "durations.tsv"
    durations = read_durations(durations_file)
    verdicts = {}
    queue = []
    for row in rows:
        if not row["test"]:
            verdicts[row["id"]] = "NOTEST"
        elif baseline[row["test"]] != "PASS":
            verdicts[row["id"]] = "BASELINE"
        else:
            queue.append(row)
    queue.sort(key=lambda row: -durations.get(row["id"], float("inf")))

    def run_row(row):
        begin = time.monotonic()
        verdict, build_cpu, run_cpu = run_mutant(root, row, args.timeout, runtime)
        if verdict == "SURVIVED" and prove_equivalent(root, row):
            verdict = "EQUIVALENT"
        return verdict, time.monotonic() - begin, build_cpu, run_cpu

    cpu_total = {"build": 0.0, "run": 0.0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_row, row): row for row in queue}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdicts[row["id"]], durations[row["id"]], build_cpu, run_cpu = future.result()
            cpu_total["build"] += build_cpu
            cpu_total["run"] += run_cpu
            waived = f" (waived: {row['waiver']})" if row in waivers else ""
            print(f"{verdicts[row['id']]} {row['id']} {row['file']}:{row['line']} {row['test']} "
                  f"({durations[row['id']]:.0f} s, CPU {build_cpu:.0f} s build "
                  f"{run_cpu:.0f} s run){waived}", flush=True)
    durations_file.parent.mkdir(parents=True, exist_ok=True)
    durations_file.write_text("".join(f"{k}\t{v:.1f}\n" for k, v in sorted(durations.items())))

    # Count kills, proved equivalents and survivors that carry a waiver
    passed = failed = 0
    for row in rows:
        verdict = verdicts[row["id"]]
        if verdict in ("KILLED", "EQUIVALENT") or (verdict == "SURVIVED" and row in waivers):
            passed += 1
        else:
            failed += 1
            print(f"  not killed: {row['id']} {verdict} {row['file']}:{row['line']} "
                  f"{row['old']!r} -> {row['new']!r}")
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} allowed")
        failed += 1
    minutes, seconds = divmod(round(time.monotonic() - started), 60)
    print(f"mutants: {minutes} min {seconds} s on {jobs} jobs, CPU seconds of the rows "
          f"{cpu_total['build']:.0f} in builds and {cpu_total['run']:.0f} in runs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--seed-file", default="scripts/mutant-seed.txt")
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--modules", default="")
    draw_parser.add_argument("--per-module", type=int, default=2)
    draw_parser.add_argument("--changed-since", default="",
                             help="draw only lines added or changed since this revision")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("--timeout", type=int, default=300)
    run_parser.add_argument("--jobs", type=int, default=0)
    run_parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        return draw(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
