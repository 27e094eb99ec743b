#!/usr/bin/env python3
"""Karakul-QRS layout table"""

import argparse
import re
import sys
from pathlib import Path

FIELDS = ["cells", "macros", "area", "utilization", "unrouted",
          "setup_WC", "hold_WC", "setup_BC", "hold_BC"]
# Reports written before the reset was timed lack these, and a unit whose
# reset reaches no clear pin writes none. Both fail, unless the routed netlist
# holds no flop with an asynchronous clear, so that no such check exists.
RESET_FIELDS = ["recovery_WC", "removal_WC", "recovery_BC", "removal_BC"]
CLEAR_FLOP = "DFFASRHQN"


def read_unit(build, unit):
    """Return the figures of one unit, or raise ValueError naming what is missing."""
    reports = build / unit / "reports" / "asap7" / unit / "base"
    corners = reports / "krk_corners.rpt"
    drc = reports / "5_route_drc.rpt"
    if not corners.is_file():
        raise ValueError(f"no {corners.name}, the flow did not finish")
    figures = {}
    for number, line in enumerate(corners.read_text().splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?[0-9.]+|none)", line.strip())
        if not match:
            raise ValueError(f"{corners.name} line {number} not parsed: {line!r}")
        figures[match.group(1)] = None if match.group(2) == "none" else float(match.group(2))
    missing = [field for field in FIELDS if figures.get(field) is None]
    if missing:
        raise ValueError(f"{corners.name} lacks {', '.join(missing)}")

    # The router writes its report only when violations are left
    figures["drc"] = 0
    if drc.is_file():
        figures["drc"] = sum(1 for line in drc.read_text().splitlines()
                             if "violation type" in line)
    elif not (build / unit / "results" / "asap7" / unit / "base" / "5_route.odb").is_file():
        raise ValueError("no routed design")

    # Count the flops with an asynchronous clear in the routed netlist
    netlist = build / unit / "results" / "asap7" / unit / "base" / "6_final.v"
    if not netlist.is_file():
        raise ValueError(f"no {netlist.name}")
    figures["clear_flops"] = netlist.read_text().count(CLEAR_FLOP)
    return figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    print(f"{'unit':24} {'cells':>8} {'macros':>6} {'area um2':>10} {'util %':>6} "
          f"{'setup WC':>9} {'hold BC':>8} {'hold WC':>8} {'recovery':>8} {'removal':>8} "
          f"{'DRC':>5} {'unrouted':>8}  verdict")
    failed = 0
    for unit in args.units:
        try:
            fig = read_unit(args.build, unit)
        except (OSError, ValueError) as error:
            print(f"{unit:24} FAIL {error}")
            failed += 1
            continue
        problems = [name for name, bad in (
            ("setup WC", fig["setup_WC"] < 0), ("hold BC", fig["hold_BC"] < 0),
            ("hold WC", fig["hold_WC"] < 0), ("DRC", fig["drc"] > 0),
            ("unrouted", fig["unrouted"] > 0)) if bad]
        no_clear = fig["clear_flops"] == 0 and all(fig.get(field) is None for field in RESET_FIELDS)
        for field in RESET_FIELDS:
            check = field.replace("_", " ")
            if fig.get(field) is None and not no_clear:
                problems.append(f"{check} not reported")
            elif fig.get(field) is not None and fig[field] < 0:
                problems.append(check)
        # Worst recovery and removal over both corners
        reset = {}
        for check in ("recovery", "removal"):
            slacks = [fig.get(f"{check}_{corner}") for corner in ("WC", "BC")]
            if no_clear:
                reset[check] = "no clear"
            else:
                reset[check] = "-" if None in slacks else f"{min(slacks):.1f}"
        verdict = "FAIL " + ", ".join(problems) if problems else "pass"
        failed += bool(problems)
        print(f"{unit:24} {fig['cells']:8.0f} {fig['macros']:6.0f} {fig['area']:10.1f} "
              f"{fig['utilization']:6.1f} {fig['setup_WC']:9.1f} {fig['hold_BC']:8.1f} "
              f"{fig['hold_WC']:8.1f} {reset['recovery']:>8} {reset['removal']:>8} "
              f"{fig['drc']:5.0f} {fig['unrouted']:8.0f}  {verdict}")
    print(f"{len(args.units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
