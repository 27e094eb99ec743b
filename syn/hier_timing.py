#!/usr/bin/env python3
"""Hierarchical timing of a synthesized netlist with OpenSTA timing models"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
MODULE = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def plain(name):
    """Give an escaped module name a plain one that Liberty also accepts."""
    if name.startswith("\\"):
        return re.sub(r"\W", "_", name[1:])
    return name


def read_netlist(path):
    bodies = {}
    children = {}
    own_cells = {}
    name = None
    lines = []
    attributes = ""
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE.match(line)
                # Skip the empty body of a macro, so that its Liberty cell is used
                if match and "blackbox" in attributes:
                    name = ""
                elif match:
                    name = plain(match.group(1))
                    lines = ["module " + name + line[match.end(1):].lstrip()]
                    children[name] = {}
                    own_cells[name] = 0
                attributes = attributes + line if line.startswith("(*") else ""
                continue
            match = INSTANCE.match(line)
            if name == "":
                pass
            elif match:
                kind = match.group(1)
                children[name][kind] = children[name].get(kind, 0) + 1
                lines.append((kind, line[match.end(1):]))
            else:
                lines.append(line)
            if line.startswith("endmodule"):
                if name:
                    bodies[name] = lines
                name = None

    # Split instances into kept modules and library cells
    for module, kinds in children.items():
        modules = {}
        for kind, count in kinds.items():
            if plain(kind) in bodies:
                modules[plain(kind)] = count
            else:
                own_cells[module] += count
        children[module] = modules
    return bodies, children, own_cells


def post_order(top, children):
    order = []
    seen = set()

    def visit(module):
        if module in seen:
            return
        seen.add(module)
        for child in sorted(children[module]):
            visit(child)
        order.append(module)

    visit(top)
    return order


def instance_counts(top, children, order):
    counts = {module: 0 for module in order}
    counts[top] = 1
    for module in reversed(order):
        for child, count in children[module].items():
            counts[child] += counts[module] * count
    return counts


def write_part(path, module, bodies, children, modelled):
    """Write the netlist of module with every modelled module below it left out."""
    used = []
    stack = [module]
    seen = set()
    while stack:
        name = stack.pop()
        if name in seen:
            continue
        seen.add(name)
        used.append(name)
        for child in children[name]:
            if child not in modelled:
                stack.append(child)
    models = set()
    with open(path, "w") as part:
        for name in used:
            for line in bodies[name]:
                if isinstance(line, tuple):
                    kind = plain(line[0])
                    if kind in modelled:
                        models.add(kind)
                    part.write("  " + kind + line[1])
                else:
                    part.write(line)
    return sorted(models)


def read_result(path):
    result = {"paths": [], "failing": []}
    with open(path) as text:
        for line in text:
            fields = line.rstrip("\n").split("\t")
            if fields[0] in ("path", "failing"):
                result[fields[0] + ("s" if fields[0] == "path" else "")].append(fields[1:])
            else:
                result[fields[0]] = fields[1]
    return result


def read_stat(path):
    with open(path) as stat:
        text = stat.read()
    total = text[text.rfind("\n=== "):]
    cells = re.search(r"^\s*(\d+)\s+(?:\S+\s+)?cells$", total, re.M)
    areas = re.findall(r"Chip area for (?:top )?module '.*': (\S+)", text)
    macros = re.findall(r"^\s*(\d+)\s+\S+\s+(fake\S+)$", total, re.M)
    return (cells.group(1) if cells else "unknown",
            "%.1f" % float(areas[-1]) if areas else "unknown",
            ", ".join("%s %s" % macro for macro in macros) or "none")


def number(text):
    return float(text) if text not in ("", "none") else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--stat", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--threshold", type=int, default=4000)
    parser.add_argument("--threshold-once", type=int, default=200000)
    parser.add_argument("--memory-kb", type=int, default=12000000)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "timing.tcl")
    os.makedirs(args.work, exist_ok=True)

    # Choose the modules that get a model, from the leaves up. A module used
    # once stays in its parent unless the parent would grow too large.
    print("read %s" % args.netlist, flush=True)
    bodies, children, own_cells = read_netlist(args.netlist)
    order = post_order(args.top, children)
    counts = instance_counts(args.top, children, order)
    run_cells = {}
    modelled = set()
    for module in order:
        run_cells[module] = own_cells[module] + sum(
            count * run_cells[child] for child, count in children[module].items()
            if child not in modelled)
        limit = args.threshold if counts[module] > 1 else args.threshold_once
        if module != args.top and run_cells[module] >= limit:
            modelled.add(module)
    runs = [module for module in order if module in modelled or module == args.top]
    print("%d distinct modules, %d timed alone with a model each, then %s"
          % (len(order), len(runs) - 1, args.top), flush=True)

    # Cut out every module's part and the models that it reads
    parts = {}
    for module in runs:
        part = os.path.join(args.work, module + ".v")
        models = write_part(part, module, bodies, children, modelled - {module})
        parts[module] = (part, models, run_cells[module])

    def time_module(module, slews):
        part, models, run_cells = parts[module]
        env = dict(os.environ,
                   KRK_SLEWS=slews,
                   KRK_SLEW_OUT=os.path.join(args.work, module + ".slews"),
                   KRK_MODULE=module,
                   KRK_NETLIST=part,
                   KRK_SDC=args.sdc,
                   KRK_LIBS=args.libs,
                   KRK_MODELS=" ".join(os.path.join(args.work, name + ".lib")
                                       for name in models),
                   KRK_MODEL_OUT="" if module == args.top
                   else os.path.join(args.work, module + ".lib"),
                   KRK_REPORT=os.path.join(args.work, module + ".rpt"),
                   KRK_RESULT=os.path.join(args.work, module + ".result"))
        start = time.time()
        with open(os.path.join(args.work, module + ".log"), "w") as log:
            status = subprocess.run(
                ["bash", "-c", "ulimit -v %d && exec sta -no_init -no_splash -exit %s"
                 % (args.memory_kb, script)],
                env=env, stdout=log, stderr=subprocess.STDOUT).returncode
        result_path = env["KRK_RESULT"]
        if status != 0 or not os.path.exists(result_path):
            return None, "status %d, see %s.log" % (status, os.path.join(args.work, module))
        result = read_result(result_path)
        os.remove(result_path)
        ports = [number(result[group + "_slack"]) for group in ("input", "output")]
        ports = [slack for slack in ports if slack is not None]
        result["port_slack"] = "%.1f" % min(ports) if ports else "none"
        result["port_tns"] = sum(float(result[group + "_tns"]) for group in ("input", "output"))
        result["port_failing"] = sum(int(result[group + "_failing"])
                                     for group in ("input", "output"))
        return result, "%.0f s" % (time.time() - start)

    # Time every module once the models that it reads exist. The first pass
    # finds the slew at every model input, and the second gives each module
    # the worst of these at its inputs.
    for step in ("first", "second"):
        slews = {}
        if step == "second":
            for module in runs:
                with open(os.path.join(args.work, module + ".slews")) as text:
                    for line in text:
                        model, kind, port, value = line.split("\t")
                        key = (model, kind, port)
                        slews[key] = max(slews.get(key, 0.0), float(value))
            for module in runs:
                with open(os.path.join(args.work, module + ".slews.in"), "w") as text:
                    for (model, kind, port), value in sorted(slews.items()):
                        if model == module and value > 0.0:
                            text.write("%s {%s} %.2f\n" % (kind, port, value))
        print("%s pass" % step, flush=True)
        results = {}
        waiting = list(runs)
        running = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            while waiting or running:
                for module in list(waiting):
                    if len(running) < args.jobs and all(
                            model in results for model in parts[module][1]):
                        waiting.remove(module)
                        slew_file = "" if step == "first" else os.path.join(
                            args.work, module + ".slews.in")
                        running[pool.submit(time_module, module, slew_file)] = module
                        print("time %s (%d cells, %d models)"
                              % (module, parts[module][2], len(parts[module][1])), flush=True)
                done, _ = concurrent.futures.wait(
                    running, return_when=concurrent.futures.FIRST_COMPLETED)
                for future in done:
                    module = running.pop(future)
                    result, note = future.result()
                    if result is None:
                        print("FAIL timing of %s stopped with %s" % (module, note))
                        pool.shutdown(cancel_futures=True)
                        return 1
                    results[module] = result
                    print("  %s: internal %s ps, ports %s ps, %s (%d of %d)"
                          % (module, result["internal_slack"], result["port_slack"], note,
                             len(results), len(runs)), flush=True)

    # Combine the runs. A path inside a module counts once per instance, and
    # the port budgets of a module count only at the top.
    worst = None
    internal = None
    tns = 0.0
    failing = 0
    paths = []
    kinds = []
    for module in runs:
        result = results[module]
        groups = ["internal", "port"] if module == args.top else ["internal"]
        for group in groups:
            slack = number(result[group + "_slack"])
            if slack is not None:
                worst = slack if worst is None else min(worst, slack)
            tns += float(result[group + "_tns"]) * counts[module]
            failing += int(result[group + "_failing"]) * counts[module]
        slack = number(result["internal_slack"])
        if slack is not None:
            internal = slack if internal is None else min(internal, slack)
        for kind in result["failing"]:
            if kind[0] in groups or (module == args.top and kind[0] != "internal"):
                kinds.append((float(kind[2]), int(kind[1]) * counts[module], module, kind[3:]))
        for path in result["paths"]:
            if path[0] in groups or (module == args.top and path[0] != "internal"):
                paths.append((float(path[1]), module, path[2:]))
    paths.sort(key=lambda path: path[0])
    kinds.sort(key=lambda kind: kind[0])

    cells, area, macros = read_stat(args.stat)
    with open(args.report, "w") as report:
        report.write("== runs, bottom-up (slack in ps, ports against the budgets)\n")
        report.write("%-40s %9s %10s %10s %10s\n" % (
            "module", "instances", "cells", "internal", "ports"))
        for module in runs:
            result = results[module]
            report.write("%-40s %9d %10s %10s %10s\n" % (
                module, counts[module], result["cells"], result["internal_slack"],
                result["port_slack"]))
        report.write("== summary\n")
        report.write("design           %s, %d modules timed alone and modelled\n"
                     % (args.top, len(runs) - 1))
        report.write("cells            %s\n" % cells)
        report.write("area             %s um^2, macros included\n" % area)
        report.write("macros           %s\n" % macros)
        report.write("worst slack      %s ps at corner WC\n"
                     % ("none" if worst is None else "%.1f" % worst))
        report.write("total negative   %.1f ps over %d endpoints, every instance counted\n"
                     % (tns, failing))
        report.write("flop to flop     %s ps worst slack\n"
                     % ("none" if internal is None else "%.1f" % internal))
        report.write("== failing endpoints by instances crossed (worst slack, endpoints, run)\n")
        for slack, endpoints, module, (start, end, crossed) in kinds:
            report.write("%8.1f  %d in %s\n          via  %s\n          e.g. %s\n"
                         "          to   %s\n" % (slack, endpoints, module, crossed, start, end))
        report.write("== worst paths (slack, run, start, end, instances crossed)\n")
        for slack, module, (start, end, crossed) in paths[:10]:
            report.write("%8.1f  %s\n          from %s\n          to   %s\n"
                         "          via  %s\n" % (slack, module, start, end, crossed))
    return 0


if __name__ == "__main__":
    sys.exit(main())
