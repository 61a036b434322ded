#!/usr/bin/env python3
"""Per-unit layout figures from the OpenROAD flow's reports (make pnr).

Reads, for each unit and flow variant under RUNS/<unit>:
  reports/<platform>/<design>/<variant>/mtm_final.rpt  (syn/pnr/final_checks.tcl)
  logs/<platform>/<design>/<variant>/5_2_route.json    (detailed router metrics)
and prints cells, macros, area, utilization, routed nets, router DRC count and the worst
setup and hold slack at each corner. A missing report or a line it cannot parse fails it.
"""
import argparse
import json
import re
import sys
from pathlib import Path

UNITS = ["mtm_gate_timebase", "mtm_gate", "mtm_ingress", "mtm_egress", "mtm_regs", "mtm_pool",
         "mtm_reserve", "mtm_bankarray"]
CORNERS = ["slow", "fast"]
PATH_LINE = re.compile(r"^(setup|hold) (\S+) (-?\d+\.\d+) (\S+) (\S+)$")
LINES = {
    "nets": re.compile(r"^nets (\d+) routed (\d+)$"),
    "cells": re.compile(r"^cells (\d+) area (\d+\.\d+)$"),
    "macros": re.compile(r"^macros (\d+) area (\d+\.\d+)$"),
    "die": re.compile(r"^die (\d+\.\d+) (\d+\.\d+) core_area (\d+\.\d+) utilization (\d+\.\d+)$"),
    "unrouted": re.compile(r"^unrouted (\S+)$"),
}
DRC_METRIC = "detailedroute__route__drc_errors"


class Missing(Exception):
    pass


def parse_final(path):
    if not path.is_file():
        raise Missing(f"{path} missing")
    fig = {"paths": {}, "unrouted": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = PATH_LINE.match(line)
        if match:
            kind, corner, slack, start, end = match.groups()
            fig["paths"][(kind, corner)] = (float(slack), start, end)
            continue
        for key, pattern in LINES.items():
            match = pattern.match(line)
            if match:
                if key == "unrouted":
                    fig["unrouted"].append(match.group(1))
                else:
                    fig[key] = match.groups()
                break
        else:
            raise Missing(f"{path}:{number}: line not parsed: {line!r}")
    for key in ("nets", "cells", "macros", "die"):
        if key not in fig:
            raise Missing(f"{path}: no '{key}' line")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if (kind, corner) not in fig["paths"]:
                raise Missing(f"{path}: no '{kind} {corner}' line")
    return fig


def drc_count(log_dir):
    path = log_dir / "5_2_route.json"
    if not path.is_file():
        raise Missing(f"{path} missing")
    metrics = json.loads(path.read_text())
    if DRC_METRIC not in metrics:
        raise Missing(f"{path}: no {DRC_METRIC}")
    return int(metrics[DRC_METRIC])


def designs(runs, unit):
    """(design, variant, reports dir, logs dir) of every variant run of the unit."""
    found = []
    for reports in sorted((runs / unit / "reports").glob("*/*/*")):
        platform, design, variant = reports.parts[-3:]
        logs = runs / unit / "logs" / platform / design / variant
        found.append((design, variant, reports, logs))
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--runs", type=Path, required=True, help="folder with one run per unit")
    parser.add_argument("--variant", help="only this FLOW_VARIANT (all present by default)")
    parser.add_argument("units", nargs="*", help=f"units, all by default: {' '.join(UNITS)}")
    args = parser.parse_args()

    rows = []
    problems = []
    for unit in args.units or UNITS:
        runs = [d for d in designs(args.runs, unit) if args.variant in (None, d[1])]
        if not runs:
            problems.append(f"{unit}: no run under {args.runs / unit / 'reports'}")
            continue
        for design, variant, reports, logs in runs:
            try:
                fig = parse_final(reports / "mtm_final.rpt")
                drc = drc_count(logs)
            except Missing as err:
                problems.append(f"{design} {variant}: {err}")
                continue
            rows.append((design, variant, fig, drc))

    header = ["design", "variant", "cells", "macros", "area um2", "util", "nets routed",
              "DRC"] + [f"{kind} {corner}" for corner in CORNERS for kind in ("setup", "hold")] \
        + ["closed"]
    print(" | ".join(header))
    for design, variant, fig, drc in rows:
        nets, routed = (int(x) for x in fig["nets"])
        cells, cell_area = int(fig["cells"][0]), float(fig["cells"][1])
        macros, macro_area = int(fig["macros"][0]), float(fig["macros"][1])
        die_w, die_h, _, util = (float(x) for x in fig["die"])
        slacks = [fig["paths"][(kind, corner)][0] for corner in CORNERS
                  for kind in ("setup", "hold")]
        closed = routed == nets and drc == 0 and min(slacks) >= 0
        print(" | ".join([design, variant, str(cells), str(macros),
                          f"{cell_area + macro_area:.0f} (die {die_w:.0f} x {die_h:.0f})",
                          f"{100 * util:.1f}%", f"{routed}/{nets}", str(drc)]
                         + [f"{s:+.3f}" for s in slacks] + ["yes" if closed else "NO"]))
        for (kind, corner), (slack, start, end) in sorted(fig["paths"].items()):
            if slack < 0:
                print(f"  {design} {variant}: {kind} {corner} {slack:+.3f} ns from {start} to {end}")
        for name in fig["unrouted"]:
            print(f"  {design} {variant}: unrouted net {name}")
    for problem in problems:
        print(f"MISSING {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
