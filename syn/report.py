#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

SEQUENTIAL_PREFIXES = ("sg13g2_df", "sg13g2_sdf", "sg13g2_dl", "RM_IHPSG13_")
PORT_TYPES = ("in", "out")
PATH_LINE = re.compile(r"^\s*(?:\d+\s+)?-?[\d.]+\s+-?[\d.]+\s+[v^]\s+(\S+)\s+\((\S+)\)\s*$")
SLACK_LINE = re.compile(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)")
ARRIVAL_LINE = re.compile(r"^\s*(-?[\d.]+)\s+data arrival time")
CLOCK_LINE = re.compile(r"^\s*-?[\d.]+\s+-?[\d.]+\s+(?:[v^]\s+)?(?:clock \S+ \((?:rise|fall) edge\)"
                        r"|clock network delay \((?:ideal|propagated)\)|input external delay)\s*$")


class ReportError(Exception):
    pass


def read_section(build, name):
    path = build / name
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"{path}: empty")
    return text


def strip_name(name):
    return name[1:] if name.startswith("\\") else name


def base_name(module):
    return module.split("$", 1)[0]


def macro_area(sram_lib, cell, cache):
    if cell not in cache:
        matches = sorted(Path(sram_lib).glob(f"{cell}_slow_*.lib"))
        if not matches:
            raise ReportError(f"no slow Liberty file for {cell} in {sram_lib}")
        found = re.search(r"^\s*area\s*:\s*([\d.]+)", matches[0].read_text(), re.M)
        if not found:
            raise ReportError(f"{matches[0]}: no area")
        cache[cell] = float(found.group(1))
    return cache[cell]


def parse_stat(build, top, sram_lib, area_cache):
    try:
        stat = json.loads(read_section(build, "stat.json"))
        modules = {strip_name(name): body for name, body in stat["modules"].items()}
    except (json.JSONDecodeError, KeyError, TypeError) as error:
        raise ReportError(f"{build / 'stat.json'}: cannot parse ({error})")
    if top not in modules:
        raise ReportError(f"{build / 'stat.json'}: no module {top}")

    # instance count of every module, walking down from the top
    children = {}
    for name, body in modules.items():
        counts = {strip_name(cell): count for cell, count in body["num_cells_by_type"].items()}
        children[name] = {cell: count for cell, count in counts.items() if cell in modules}

    multiplicity = {}

    def instances(name):
        if name not in multiplicity:
            if name == top:
                multiplicity[name] = 1
            else:
                multiplicity[name] = sum(
                    instances(parent) * kids[name]
                    for parent, kids in children.items()
                    if name in kids
                )
        return multiplicity[name]

    # stat gives hierarchical areas, so each module keeps only its own cells here
    local_area = {}
    for name, body in modules.items():
        local_area[name] = float(body["area"]) - sum(
            count * float(modules[child]["area"]) for child, count in children[name].items())

    # a sub-unit counts towards the unit instance that holds it
    parents = {child: parent for parent, kids in children.items() for child in kids}

    def unit_of_module(name):
        if name == top:
            return "mtm_top (glue)" if base_name(top) == "mtm_top" else base_name(top)
        if parents.get(name) in (None, top):
            return base_name(name)
        return unit_of_module(parents[name])

    units = {}
    submodules = {}
    macros = {}
    for name, body in modules.items():
        count = instances(name)
        if count == 0:
            continue
        unit = unit_of_module(name)
        row = units.setdefault(unit, {"instances": 0, "cells": 0, "macros": 0, "area": 0.0,
                                      "macro_area": 0.0})
        if parents.get(name) in (None, top):
            row["instances"] += count
        row["area"] += count * local_area[name]
        sub = submodules.setdefault((unit, base_name(name)), {"instances": 0, "cells": 0,
                                                             "area": 0.0})
        sub["instances"] += count
        sub["area"] += count * local_area[name]
        for cell, cells in body["num_cells_by_type"].items():
            cell = strip_name(cell)
            if cell in modules:
                continue
            if cell.startswith("RM_IHPSG13_"):
                row["macros"] += count * cells
                row["macro_area"] += count * cells * macro_area(sram_lib, cell, area_cache)
                macros[cell] = macros.get(cell, 0) + count * cells
            else:
                row["cells"] += count * cells
                sub["cells"] += count * cells
    return units, submodules, macros


def parse_paths(build, name):
    text = read_section(build, name)
    blocks = text.split("Startpoint: ")[1:]
    if not blocks:
        raise ReportError(f"{build / name}: no path")
    paths = []
    for block in blocks:
        lines = block.splitlines()
        start = lines[0].split(" (")[0].strip()
        end_index = next((index for index, line in enumerate(lines)
                          if line.startswith("Endpoint: ")), None)
        end_line = lines[end_index] if end_index is not None else None
        slack = next((SLACK_LINE.match(line) for line in lines if SLACK_LINE.match(line)), None)
        arrival = next((ARRIVAL_LINE.match(line) for line in lines if ARRIVAL_LINE.match(line)), None)
        if end_line is None or slack is None or arrival is None:
            raise ReportError(f"{build / name}: cannot parse the path from {start}")
        end = end_line[len("Endpoint: "):].split(" (")[0].strip()
        start_is_port = "input port" in " ".join(lines[:end_index])
        end_is_port = "output port" in " ".join(lines[end_index:end_index + 2])

        # combinational cells between launch and capture
        combinational = []
        rule = next((index for index, line in enumerate(lines) if line.startswith("-----")), None)
        if rule is None:
            raise ReportError(f"{build / name}: no table in the path from {start}")
        for line in lines[rule + 1:]:
            if ARRIVAL_LINE.match(line):
                break
            if not line.strip() or CLOCK_LINE.match(line):
                continue
            match = PATH_LINE.match(line)
            if not match:
                raise ReportError(f"{build / name}: cannot parse '{line.strip()}'")
            pin, cell = match.groups()
            instance = pin.rsplit("/", 1)[0]
            if cell in PORT_TYPES or cell.startswith(SEQUENTIAL_PREFIXES):
                continue
            if instance not in combinational:
                combinational.append(instance)
        paths.append({"start": start, "end": end, "start_is_port": start_is_port,
                      "end_is_port": end_is_port, "slack": float(slack.group(1)),
                      "arrival": float(arrival.group(1)), "levels": len(combinational)})
    return paths


def parse_value(build, name, label):
    text = read_section(build, name)
    match = re.search(rf"^{label}\s+(-?[\d.]+)\s*$", text, re.M)
    if not match:
        raise ReportError(f"{build / name}: no '{label}' line")
    return float(match.group(1))


CORNERS = ("slow", "fast")
RESET_COUNT_LINE = re.compile(r"^reset_pins (\d+) recovery (\d+) removal (\d+)$")
RESET_TREE_LINE = re.compile(r"^tree buffers (\d+) fanout (\d+) cell (\S+)$")
RESET_PATH_LINE = re.compile(r"^(recovery|removal|output max|output min) (slow|fast) "
                             r"(?:(-?\d+\.\d+) (\S+) (\S+) (\d+)|none)$")
RESET_CHECKS = ("recovery", "removal", "output max", "output min")


# figures of the reset release (syn/reset_tree.tcl): every line present and parsed
def parse_reset(folder):
    text = read_section(folder, "reset.txt")
    reset = {"paths": {}}
    for line in text.splitlines():
        count = RESET_COUNT_LINE.match(line)
        tree = RESET_TREE_LINE.match(line)
        path = RESET_PATH_LINE.match(line)
        if count:
            reset["pins"], reset["recovery_pins"], reset["removal_pins"] = map(int, count.groups())
        elif tree:
            reset["buffers"], reset["fanout"], reset["cell"] = (int(tree.group(1)),
                                                               int(tree.group(2)), tree.group(3))
        elif path:
            check, corner, slack, start, end, levels = path.groups()
            reset["paths"][(check, corner)] = None if slack is None else {
                "slack": float(slack), "start": start, "end": end, "levels": int(levels)}
        else:
            raise ReportError(f"{folder / 'reset.txt'}: cannot parse '{line}'")
    for key in ("pins", "buffers"):
        if key not in reset:
            raise ReportError(f"{folder / 'reset.txt'}: no reset_pins or tree line")
    for check in RESET_CHECKS:
        for corner in CORNERS:
            if (check, corner) not in reset["paths"]:
                raise ReportError(f"{folder / 'reset.txt'}: no '{check} {corner}' line")
    return reset


# every reset pin timed, a recovery and removal path at each corner, no negative slack
def reset_failures(name, reset):
    failures = []
    if reset["pins"] == 0:
        failures.append(f"{name}: the synchronized reset reaches no reset pin")
    for check, key in (("recovery", "recovery_pins"), ("removal", "removal_pins")):
        if reset[key] != reset["pins"]:
            failures.append(f"{name}: {reset['pins'] - reset[key]} of {reset['pins']} reset pins "
                            f"have no {check} check")
    for (check, corner), path in sorted(reset["paths"].items()):
        if path is None:
            if check in ("recovery", "removal"):
                failures.append(f"{name}: no {check} path at the {corner} corner")
        elif path["slack"] < 0:
            failures.append(f"{name}: reset {check} at the {corner} corner misses by "
                            f"{-path['slack']:.3f} ns ({path['start']} to {path['end']})")
    return failures


def reset_slack(reset, check, corner):
    path = reset["paths"][(check, corner)]
    return "none" if path is None else f"{path['slack']:.3f}"


def parse_runtime(build):
    text = read_section(build, "runtime.txt")
    steps = {}
    for line in text.splitlines():
        match = re.fullmatch(r"(synth|sta) (\d+)", line.strip())
        if not match:
            raise ReportError(f"{build / 'runtime.txt'}: cannot parse '{line}'")
        steps[match.group(1)] = int(match.group(2))
    if set(steps) != {"synth", "sta"}:
        raise ReportError(f"{build / 'runtime.txt'}: synth or sta time missing")
    return steps


def unit_of(point, is_port, top):
    if is_port:
        return "port"
    if top != "mtm_top":
        return top
    match = re.search(r"u_([a-z_]+)", point.split("/", 1)[0]) if "/" in point else None
    return "mtm_" + match.group(1) if match else top


def table(headings, rows):
    cells = [headings] + [[str(value) for value in row] for row in rows]
    widths = [max(len(row[column]) for row in cells) for column in range(len(headings))]
    lines = []
    for index, row in enumerate(cells):
        lines.append("  ".join(value.ljust(width) for value, width in zip(row, widths)).rstrip())
        if index == 0:
            lines.append("  ".join("-" * width for width in widths))
    return lines


# worst path of one budget report of a unit run, None when the unit has no such path
def parse_budget(folder, name):
    text = read_section(folder, name)
    if "Startpoint: " not in text:
        if text.strip() != "No paths found.":
            raise ReportError(f"{folder / name}: cannot parse")
        return None
    return min(parse_paths(folder, name), key=lambda path: path["slack"])


BUDGET_KINDS = (("input", "budget_in.txt"), ("output", "budget_out.txt"),
                ("through", "budget_through.txt"))


def report_budgets(units_dir, top):
    from synth_units import unit_dir, unit_path

    names = [line.strip() for line in read_section(units_dir, "units.txt").splitlines()
             if line.strip()]
    worst = {}
    reset_worst = {}
    failures = []
    for name in names:
        folder = units_dir / unit_dir(unit_path(name, top))
        same = folder / "same_as.txt"
        if same.is_file():
            folder = units_dir / unit_dir(unit_path(same.read_text().strip(), top))
        instance = unit_path(name, top)
        unit = unit_of(instance + "/", False, top)
        # the synchronizer's rst_ni is the asynchronous reset itself (syn/sta_unit.tcl)
        if base_name(name) != "mtm_reset_sync":
            reset = parse_reset(folder)
            failures += reset_failures(instance, reset)
            for (check, corner), path in reset["paths"].items():
                key = (unit, corner, check)
                if path is not None and (reset_worst.get(key) is None
                                         or path["slack"] < reset_worst[key]["slack"]):
                    reset_worst[key] = path
                else:
                    reset_worst.setdefault(key, None)
        for kind, file_name in BUDGET_KINDS:
            path = parse_budget(folder, file_name)
            if path is None:
                continue
            key = (unit, kind)
            if key not in worst or path["slack"] < worst[key]["slack"]:
                worst[key] = dict(path, instance=instance)
    rows = []
    for unit, kind in sorted(worst):
        path = worst[(unit, kind)]
        rows.append([unit, kind, f"{path['slack']:.3f}", f"{path['arrival']:.3f}", path["levels"],
                     path["instance"], path["start"], path["end"]])
        if path["slack"] < 0:
            failures.append(f"{unit} {kind} budget exceeded by {-path['slack']:.3f} ns "
                            f"({path['instance']}: {path['start']} to {path['end']})")
    lines = ["Port budgets of each unit run alone", ""]
    lines += table(["Unit", "Paths", "Slack", "Arrival", "Levels", "Instance", "Startpoint",
                    "Endpoint"], rows)
    lines.append("")

    reset_rows = []
    for unit in sorted({key[0] for key in reset_worst}):
        for corner in CORNERS:
            row = [unit, corner]
            for check in RESET_CHECKS:
                path = reset_worst[(unit, corner, check)]
                row.append("none" if path is None else f"{path['slack']:.3f}")
            reset_rows.append(row)
    lines += ["Release of rst_ni in each unit run alone, worst instance, slack (ns)", ""]
    lines += table(["Unit", "Corner", "Recovery", "Removal", "To output, max",
                    "To output, min"], reset_rows)
    lines.append("")
    return lines, failures


def report_build(build, sram_lib, area_cache):
    top = build.name
    units, submodules, macros = parse_stat(build, top, sram_lib, area_cache)
    paths = parse_paths(build, "paths.txt")
    internal = parse_paths(build, "internal.txt")
    pairs = parse_paths(build, "pairs.txt")
    per_unit = {}
    for path in pairs:
        unit = unit_of(path["end"], path["end_is_port"], top)
        if unit not in per_unit or path["slack"] < per_unit[unit]["slack"]:
            per_unit[unit] = path
    wns = parse_value(build, "wns.txt", "wns max")
    tns = parse_value(build, "tns.txt", "tns max")
    worst = parse_value(build, "worst.txt", "worst slack max")
    reset = parse_reset(build)
    runtime = parse_runtime(build)

    lines = [f"{top}", "", "Cells and area by unit", ""]
    unit_rows = []
    totals = {"cells": 0, "macros": 0, "area": 0.0, "macro_area": 0.0}
    for unit in sorted(units):
        row = units[unit]
        unit_rows.append([unit, row["instances"], row["cells"], row["macros"],
                          int(round(row['macro_area'])), int(round(row['area']))])
        for key in totals:
            totals[key] += row[key]
    unit_rows.append(["total", "", totals["cells"], totals["macros"],
                      int(round(totals['macro_area'])), int(round(totals['area']))])
    lines += table(["Unit", "Instances", "Cells", "Macros", "Macro area (um2)", "Area (um2)"],
                   unit_rows)
    lines.append("")

    lines += ["Cells and area by module", ""]
    module_rows = [[unit, module, row["instances"], row["cells"], int(round(row["area"]))]
                   for (unit, module), row in sorted(submodules.items())]
    lines += table(["Unit", "Module", "Instances", "Cells", "Area (um2)"], module_rows)
    lines.append("")

    macro_rows = [[cell, count, f"{area_cache[cell]:.2f}", f"{count * area_cache[cell]:.0f}"]
                  for cell, count in sorted(macros.items())]
    if macro_rows:
        lines += ["Macros", ""]
        lines += table(["Macro", "Count", "Area each (um2)", "Area (um2)"], macro_rows)
        lines.append("")

    lines += ["Setup and recovery, 15.625 ns clock", ""]
    lines += table(["Result", "Value"], [
        ["WNS, slow and fast (ns)", f"{wns:.3f}"],
        ["TNS, slow and fast (ns)", f"{tns:.3f}"],
        ["Worst slack, slow and fast (ns)", f"{worst:.3f}"],
        ["Worst internal slack, slow (ns)", f"{min(path['slack'] for path in internal):.3f}"],
        ["Synthesis time (s)", runtime["synth"]],
        ["STA time (s)", runtime["sta"]],
    ])
    lines.append("")

    lines += ["Release of the synchronized reset, slack (ns)", ""]
    lines += table(["Corner", "Recovery", "Removal", "To output, max", "To output, min"],
                   [[corner] + [reset_slack(reset, check, corner) for check in RESET_CHECKS]
                    for corner in CORNERS])
    lines.append("")
    lines.append(f"Reset pins reached: {reset['pins']}, with a recovery check "
                 f"{reset['recovery_pins']}, with a removal check {reset['removal_pins']}. "
                 f"Tree: {reset['buffers']} {reset['cell']}, at most {reset['fanout']} loads "
                 f"a net.")
    for check in RESET_CHECKS:
        for corner in CORNERS:
            path = reset["paths"][(check, corner)]
            if path is not None:
                lines.append(f"Worst {check}, {corner}: {path['start']} to {path['end']}, "
                             f"{path['levels']} tree buffers")
    lines.append("")

    lines += ["Worst path into each unit", ""]
    worst_rows = []
    for path in sorted(per_unit.values(), key=lambda path: path["slack"]):
        worst_rows.append([unit_of(path["end"], path["end_is_port"], top), f"{path['slack']:.3f}",
                          path["levels"], unit_of(path["start"], path["start_is_port"], top),
                          path["start"], path["end"]])
    lines += table(["To unit", "Slack", "Levels", "From unit", "Startpoint", "Endpoint"],
                   worst_rows)
    lines.append("")

    lines += ["Worst path of each pair of units, ten worst pairs", ""]
    pair_rows = []
    for path in sorted(pairs, key=lambda path: path["slack"])[:10]:
        pair_rows.append([unit_of(path["start"], path["start_is_port"], top),
                          unit_of(path["end"], path["end_is_port"], top), f"{path['slack']:.3f}",
                          path["levels"], path["start"], path["end"]])
    lines += table(["From unit", "To unit", "Slack", "Levels", "Startpoint", "Endpoint"],
                   pair_rows)
    lines.append("")

    lines += ["Worst paths", ""]
    path_rows = []
    for path in sorted(paths, key=lambda path: path["slack"])[:20]:
        path_rows.append([f"{path['slack']:.3f}", f"{path['arrival']:.3f}", path["levels"],
                          unit_of(path["start"], path["start_is_port"], top), path["start"],
                          unit_of(path["end"], path["end_is_port"], top), path["end"]])
    lines += table(["Slack", "Arrival", "Levels", "From unit", "Startpoint", "To unit", "Endpoint"],
                   path_rows)
    lines.append("")
    return lines, worst, reset_failures(top, reset)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sram-lib", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", type=Path, help="folder of the unit runs, for the budgets")
    parser.add_argument("--period-ps", type=float, help="clock period, for the slack target")
    parser.add_argument("--margin", type=float, default=0.2,
                        help="worst slack required, as a fraction of the period")
    parser.add_argument("builds", nargs="+", type=Path)
    args = parser.parse_args()

    area_cache = {}
    lines = []
    failures = []
    for build in args.builds:
        try:
            build_lines, worst, build_failures = report_build(build, args.sram_lib, area_cache)
            lines += build_lines
            failures += build_failures
            if args.period_ps:
                target = args.margin * args.period_ps / 1000
                if worst < target:
                    failures.append(f"{build.name} worst slack {worst:.3f} ns below "
                                    f"{target:.3f} ns")
            if args.units:
                budget_lines, budget_failures = report_budgets(args.units, build.name)
                lines += budget_lines
                failures += budget_failures
        except ReportError as error:
            lines += [f"{build.name}", "", f"failed: {error}", ""]
            failures.append(str(error))

    lines += ["Checks", ""]
    lines += [f"failed: {failure}" for failure in failures] or ["passed"]
    lines.append("")
    Path(args.out).write_text("\n".join(lines))
    print("\n".join(lines))
    for failure in failures:
        print(f"report: {failure}", file=sys.stderr)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
