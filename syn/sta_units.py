#!/usr/bin/env python3
import argparse
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from synth_units import unit_dir, unit_path


# Each distinct unit netlist is timed alone against the port budgets of the constraints. A copy
# of a mapped unit (same_as.txt) has the same logic and is not timed again.
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, type=Path, help="folder of the unit netlists")
    parser.add_argument("--script", required=True)
    parser.add_argument("--top", default="mtm_top")
    parser.add_argument("--jobs", type=int, default=3)
    args = parser.parse_args()

    units = [line.strip() for line in (args.units / "units.txt").read_text().splitlines()
             if line.strip()]
    if not units:
        print(f"sta units: no unit in {args.units / 'units.txt'}", file=sys.stderr)
        return 1
    timed = [unit for unit in units
             if not (args.units / unit_dir(unit_path(unit, args.top)) / "same_as.txt").is_file()]

    def time_unit(unit):
        out_dir = args.units / unit_dir(unit_path(unit, args.top))
        for name in ("budget_in.txt", "budget_out.txt", "budget_through.txt", "reset.txt",
                     "reset_paths.txt"):
            (out_dir / name).unlink(missing_ok=True)
        with (out_dir / "sta.log").open("w") as log:
            result = subprocess.run(["sta", "-no_splash", "-exit", args.script],
                                    stdout=log, stderr=subprocess.STDOUT,
                                    env=dict(os.environ, UNIT=unit, OUT_DIR=str(out_dir)))
        if result.returncode != 0:
            print(f"sta units: {unit} failed, see {out_dir}/sta.log", flush=True)
            return False
        return True

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(time_unit, timed))
    print(f"sta units: {len(timed)} of {len(units)} instances timed", flush=True)
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
