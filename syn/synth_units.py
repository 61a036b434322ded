#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

MODULE_LINE = re.compile(r"^module \\(\S+)")
CELL_LINE = re.compile(r"^\s+cell \\(\S+) \\(\S+)")


def read_modules(rtlil):
    modules = {}
    current = None
    for line in rtlil.open():
        match = MODULE_LINE.match(line)
        if match:
            current = modules.setdefault(match.group(1), {"lines": 0, "cells": []})
            continue
        if current is None:
            continue
        if line.startswith("end"):
            current = None
            continue
        current["lines"] += 1
        match = CELL_LINE.match(line)
        if match:
            current["cells"].append((match.group(1), match.group(2)))
    return modules


def subtree_lines(modules, name):
    body = modules[name]
    return body["lines"] + sum(subtree_lines(modules, kind)
                               for kind, _ in body["cells"] if kind in modules)


def unit_dir(instance):
    return re.sub(r"[^A-Za-z0-9_]+", "_", instance).strip("_")


def run_unit(args, unit):
    module, instance = unit
    out_dir = args.out / unit_dir(instance)
    out_dir.mkdir(parents=True, exist_ok=True)
    start = time.time()
    with (out_dir / "yosys.out").open("w") as output:
        result = subprocess.run(
            ["yosys", "-q", "-l", str(out_dir / "synth.log"), "-c", args.script, "--",
             str(out_dir), module],
            stdout=output, stderr=subprocess.STDOUT,
            env=dict(os.environ, SYN_READ=str(args.rtlil)))
    seconds = int(time.time() - start)
    (out_dir / "runtime.txt").write_text(f"synth {seconds}\n")
    netlist = out_dir / "netlist.v"
    if result.returncode != 0 or not netlist.is_file():
        print(f"units: {instance} failed after {seconds} s, see {out_dir}/synth.log", flush=True)
        return None
    print(f"units: {instance} done in {seconds} s", flush=True)
    return netlist


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtlil", required=True, type=Path)
    parser.add_argument("--script", required=True)
    parser.add_argument("--top", default="mtm_top")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    modules = read_modules(args.rtlil)
    if args.top not in modules:
        print(f"units: no module {args.top} in {args.rtlil}", file=sys.stderr)
        return 1
    units = [(kind, instance) for kind, instance in modules[args.top]["cells"]
             if kind in modules]
    if not units:
        print(f"units: {args.top} instantiates no module", file=sys.stderr)
        return 1

    # largest first, so the long runs start at once
    units.sort(key=lambda unit: subtree_lines(modules, unit[0]), reverse=True)
    (args.out / "units.txt").write_text("".join(f"{kind}\n" for kind, _ in units))

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        netlists = list(pool.map(lambda unit: run_unit(args, unit), units))
    if any(netlist is None for netlist in netlists):
        return 1
    (args.out / "netlists.txt").write_text("".join(f"{netlist}\n" for netlist in netlists))
    return 0


if __name__ == "__main__":
    sys.exit(main())
