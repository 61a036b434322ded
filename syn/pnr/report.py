#!/usr/bin/env python3
"""Per-unit layout figures from the OpenROAD flow's reports (make pnr).

Reads, for each unit and flow variant under RUNS/<unit>:
  reports/<platform>/<design>/<variant>/mtm_final.rpt  (syn/pnr/final_checks.tcl)
  logs/<platform>/<design>/<variant>/5_2_route.json    (detailed router metrics)
and prints cells, macros, area, utilization, routed nets, router DRC count, the worst setup
and hold slack at each corner (recovery and removal included) and the release of rst_ni on its
own: worst recovery, removal and rst_ni-to-output slack at each corner. A run is closed when
every signal net is routed, the router reports no DRC violation, no slack is negative and
recovery and removal are timed at both corners. A missing report, a line it cannot parse or a
run that is not closed fails it.
"""
import argparse
import json
import re
import sys
from pathlib import Path

UNITS = ["mtm_gate_timebase", "mtm_gate", "mtm_ingress", "mtm_egress", "mtm_regs", "mtm_pool",
         "mtm_reserve", "mtm_bankarray"]
CORNERS = ["slow", "fast"]
PATH_LINE = re.compile(r"^(setup|hold|recovery|removal|reset_output max|reset_output min) (\S+) "
                       r"(?:(-?\d+\.\d+) (\S+) (\S+)|none)$")
PATH_KINDS = ("setup", "hold", "recovery", "removal", "reset_output max", "reset_output min")
# a unit has flops on rst_ni, so only the path to an output may be missing
OPTIONAL_KINDS = ("reset_output max", "reset_output min")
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
            fig["paths"][(kind, corner)] = None if slack is None else (float(slack), start, end)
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
        for kind in PATH_KINDS:
            if (kind, corner) not in fig["paths"]:
                raise Missing(f"{path}: no '{kind} {corner}' line")
    return fig


def open_items(fig, drc):
    """Why a run is not closed, empty when it is."""
    nets, routed = (int(x) for x in fig["nets"])
    items = []
    if routed != nets:
        items.append(f"{nets - routed} of {nets} nets unrouted")
    if drc:
        items.append(f"{drc} router DRC violations")
    for (kind, corner), path in sorted(fig["paths"].items()):
        if path is None:
            if kind not in OPTIONAL_KINDS:
                items.append(f"no {kind} path at the {corner} corner")
        elif path[0] < 0:
            items.append(f"{kind} {corner} {path[0]:+.3f} ns from {path[1]} to {path[2]}")
    return items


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

    def slack(fig, kind, corner):
        path = fig["paths"][(kind, corner)]
        return "none" if path is None else f"{path[0]:+.3f}"

    header = ["design", "variant", "cells", "macros", "area um2", "util", "nets routed",
              "DRC"] + [f"{kind} {corner}" for corner in CORNERS for kind in ("setup", "hold")] \
        + ["closed"]
    print(" | ".join(header))
    not_closed = []
    for design, variant, fig, drc in rows:
        nets, routed = (int(x) for x in fig["nets"])
        cells, cell_area = int(fig["cells"][0]), float(fig["cells"][1])
        macros, macro_area = int(fig["macros"][0]), float(fig["macros"][1])
        die_w, die_h, _, util = (float(x) for x in fig["die"])
        items = open_items(fig, drc)
        print(" | ".join([design, variant, str(cells), str(macros),
                          f"{cell_area + macro_area:.0f} (die {die_w:.0f} x {die_h:.0f})",
                          f"{100 * util:.1f}%", f"{routed}/{nets}", str(drc)]
                         + [slack(fig, kind, corner) for corner in CORNERS
                            for kind in ("setup", "hold")]
                         + ["yes" if not items else "NO"]))
        for corner in CORNERS:
            print(f"  {design} {variant}: rst_ni {corner}: recovery "
                  f"{slack(fig, 'recovery', corner)}, removal {slack(fig, 'removal', corner)}, "
                  f"to output max {slack(fig, 'reset_output max', corner)}, "
                  f"min {slack(fig, 'reset_output min', corner)}")
        for item in items:
            print(f"  {design} {variant}: {item}")
        for name in fig["unrouted"]:
            print(f"  {design} {variant}: unrouted net {name}")
        if items:
            not_closed.append(f"{design} {variant}")
    for problem in problems:
        print(f"MISSING {problem}", file=sys.stderr)
    for name in not_closed:
        print(f"NOT CLOSED {name}", file=sys.stderr)
    return 1 if problems or not_closed else 0


if __name__ == "__main__":
    sys.exit(main())
