#!/usr/bin/env python3
"""Merge the coverage counts of every test run, report the RTL's lines and branches per unit
and per file, and check the cover points of the test plan."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
RECORD = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r"^(rtl/\S+\.svh?):(\d+)(?:-(\d+))? (line|branch|both) (\S.*)$")
ANCHOR = re.compile(r'^"([^"]+)"(?: |$)')
# cover points are the first column of the list tables in the test plan's Cover points section
PLAN_ROW = re.compile(r"^   \* - ")
PLAN_NAME = re.compile(r"``([A-Za-z][A-Za-z0-9_.]*)``")
PLAN_COLUMNS = re.compile(r"^(?:``[A-Za-z][A-Za-z0-9_.]*``)(?:, ``[A-Za-z][A-Za-z0-9_.]*``)*$")
HEADING = re.compile(r"^([=\-^~\"])\1+$")
UNITS = (("mtm_reserve", "reserve"), ("mtm_pool", "pool"), ("mtm_bankarray", "bankarray"),
         ("mtm_sram", "sram"), ("mtm_ingress", "ingress"), ("mtm_egress", "egress"),
         ("mtm_gate", "gate"), ("mtm_regs", "regs"), ("mtm_top", "top"),
         ("mtm_reset_sync", "top"), ("mtm_pkg", "pkg"))
BAR = 90.0
# every file of the product build must show points, except packages without functions in use
FILE_LIST = ROOT / "rtl/mtm_large.f"


def fields(key):
    return dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)


def unit_of(path):
    stem = Path(path).stem
    unit = next((unit for prefix, unit in UNITS if stem.startswith(prefix)), None)
    if unit is None:
        raise ValueError(f"{path} belongs to no unit of the report")
    return unit


def spanned(point):
    lines = []
    for part in (point.get("S") or point["l"]).split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def read_counts(files):
    """Sum the counts of each point over every run and instance, so an instance of another
    build adds to the same point. A line is covered when a block or branch arm that spans it
    was entered, as verilator_coverage counts it. The body of an if statement is spanned by
    its branch arm only, so the arms count as blocks too. A branch arm is its file, line,
    column and arm. A cover point is its label, and the files that hold the label are kept."""
    code = defaultdict(int)
    user = defaultdict(int)
    sources = defaultdict(set)
    for dat in files:
        for line in dat.read_text(errors="replace").splitlines():
            match = RECORD.match(line)
            if not match:
                if line.startswith("#"):
                    continue
                raise ValueError(f"{dat}: unparsed line: {line[:80]}")
            point, count = fields(match.group(1)), int(match.group(2))
            kind = point.get("t", "")
            if kind in ("line", "branch"):
                if not point.get("f", "").startswith("rtl/"):
                    continue
                if kind == "line" or point.get("S"):
                    for number in spanned(point):
                        code[(point["f"], number, "line", "")] += count
                if kind == "branch":
                    arm = f"{point.get('o', '')}@{point.get('n', '')}"
                    code[(point["f"], int(point["l"]), kind, arm)] += count
            elif kind == "user":
                user[point.get("o", "")] += count
                sources[point.get("o", "")].add(point.get("f", ""))
            elif kind == "covergroup":
                name = point.get("h", "")
                # the group's instance path is left out, so a bin is group.point.bin
                bin_name = ".".join(name.split(".")[-3:])
                user[bin_name] += count
                sources[bin_name].add(point.get("f", ""))
            else:
                raise ValueError(f"{dat}: unknown point type {kind!r}")
    return code, user, sources


def read_exclusions(path):
    """A rule carries one quoted anchor for each line it names, and the anchor must stand on
    that line of the RTL as it is now. Every rule that breaks this is listed and the report
    fails, so a rule left behind by an edit of the RTL cannot exclude other code."""
    rules = []
    errors = []
    sources = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = EXCLUSION.match(line)
        if not match:
            raise ValueError(f"{path}:{number}: not 'rtl/FILE:LINE[-LINE] line|branch|both "
                             f"\"ANCHOR\"... reason'")
        name, first, last, kind, rest = match.groups()
        first, last = int(first), int(last or first)
        rule = f"{path.name}:{number} ({name}:{first}{'' if last == first else f'-{last}'})"
        anchors = []
        while (anchor := ANCHOR.match(rest)):
            anchors.append(anchor.group(1))
            rest = rest[anchor.end():]
        if not anchors:
            errors.append(f"{rule}: no anchor")
            continue
        if not rest.strip():
            errors.append(f"{rule}: no reason")
            continue
        if first < 1 or last < first:
            errors.append(f"{rule}: no such range")
            continue
        if len(anchors) != last - first + 1:
            errors.append(f"{rule}: {len(anchors)} anchor{'' if len(anchors) == 1 else 's'} "
                          f"for {last - first + 1} lines")
            continue
        if name not in sources:
            source = ROOT / name
            sources[name] = source.read_text().splitlines() if source.is_file() else None
        text = sources[name]
        if text is None:
            errors.append(f"{rule}: no file {name}")
            continue
        for offset, anchor in enumerate(anchors):
            target = first + offset
            if target > len(text):
                errors.append(f"{rule}: {name} has {len(text)} lines, not {target}")
            elif anchor not in text[target - 1]:
                errors.append(f"{rule}: line {target} does not contain \"{anchor}\": "
                              f"{text[target - 1].strip()}")
        rules.append((name, first, last, kind, number))
    if errors:
        raise ValueError("exclusions refused:\n  " + "\n  ".join(errors))
    return rules


def excluded(rules, name, line, kind, used):
    for rule in rules:
        if rule[0] == name and rule[1] <= line <= rule[2] and rule[3] in (kind, "both"):
            used.add(rule[4])
            return True
    return False


def plan_points(path):
    """The first column of every list table in the Cover points section, up to the next
    heading of the same or a higher level. The first row of each table is its header."""
    lines = path.read_text().splitlines()
    try:
        start = lines.index("Cover points")
    except ValueError:
        raise ValueError(f"{path} has no Cover points section") from None
    rule = HEADING.match(lines[start + 1]) if start + 1 < len(lines) else None
    if not rule:
        raise ValueError(f"{path}: Cover points is not a heading")
    # levels in the order the document first uses them
    levels = []
    for number in range(1, len(lines)):
        match = HEADING.match(lines[number])
        if match and lines[number - 1].strip() and match.group(1) not in levels:
            levels.append(match.group(1))
    level = levels.index(rule.group(1))
    names = []
    header = False
    row = None
    for number in range(start + 2, len(lines)):
        line = lines[number]
        match = HEADING.match(line)
        if match and lines[number - 1].strip() and levels.index(match.group(1)) <= level:
            break
        if line.startswith(".. list-table::"):
            header = True
            continue
        # the first column runs from its row mark to the second column's mark
        if PLAN_ROW.match(line):
            row = (number + 1, [line[len("   * - "):].strip()])
            continue
        if row is None:
            continue
        if not line.startswith("     - "):
            row[1].append(line.strip())
            continue
        first, cells = row
        row = None
        if header:
            header = False
            continue
        column = " ".join(cells)
        if not PLAN_COLUMNS.match(column):
            raise ValueError(f"{path}:{first}: cover point column not ``name``[, ``name``]: "
                             f"{column}")
        names += PLAN_NAME.findall(column)
    if not names:
        raise ValueError(f"{path}: the Cover points section lists no point")
    repeated = sorted({name for name in names if names.count(name) > 1})
    if repeated:
        raise ValueError(f"{path}: cover points listed twice: {', '.join(repeated)}")
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", type=Path, help="folder of the runs' .dat files")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv/coverage/exclusions.txt")
    parser.add_argument("--plan", type=Path, default=ROOT / "doc/test_plan.rst")
    parser.add_argument("--out", type=Path, help="also write the report here")
    opts = parser.parse_args()

    rules = read_exclusions(opts.exclusions)
    files = sorted(opts.build.glob("*.dat"))
    if not files:
        print(f"no coverage data in {opts.build}")
        return 1
    code, user, sources = read_counts(files)
    points = plan_points(opts.plan)

    # points per file, with exclusions applied
    per_file = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
    missed = defaultdict(list)
    used = set()
    for (name, line, kind, arm), count in sorted(code.items()):
        if excluded(rules, name, line, kind, used):
            per_file[name]["excluded"] += 1
            continue
        per_file[name][kind][1] += 1
        if count:
            per_file[name][kind][0] += 1
        else:
            missed[name].append(f"{line}{'' if kind == 'line' else ' ' + arm}")

    out = [f"coverage of {len(files)} runs", "",
           f"{'file':40} {'lines':>15} {'branches':>15} {'excluded':>8}"]
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name in sorted(per_file):
        entry = per_file[name]
        (lh, lt), (bh, bt) = entry["line"], entry["branch"]
        out.append(f"{name:40} {lh:5}/{lt:<5} {percent(lh, lt):5.1f}% {bh:5}/{bt:<5} "
                   f"{percent(bh, bt):5.1f}% {entry['excluded']:8}")
        unit = unit_of(name) or "other"
        for index, value in enumerate((lh, lt, bh, bt)):
            units[unit][index] += value
    out += ["", f"{'unit':40} {'lines':>15} {'branches':>15}"]
    for unit, (lh, lt, bh, bt) in sorted(units.items()):
        out.append(f"{unit:40} {lh:5}/{lt:<5} {percent(lh, lt):5.1f}% {bh:5}/{bt:<5} "
                   f"{percent(bh, bt):5.1f}%")
    total = [sum(values[index] for values in units.values()) for index in range(4)]
    if not total[1] or not total[3]:
        raise ValueError(f"no line or branch of rtl/ in the {len(files)} runs")
    line_share, branch_share = percent(total[0], total[1]), percent(total[2], total[3])
    out.append(f"{'total':40} {total[0]:5}/{total[1]:<5} {line_share:5.1f}% "
               f"{total[2]:5}/{total[3]:<5} {branch_share:5.1f}%")

    listed = [line.strip() for line in FILE_LIST.read_text().splitlines()
              if line.strip().endswith(".sv")]
    absent = [name for name in listed if name not in per_file and not name.endswith("_pkg.sv")]
    if absent:
        out += ["", "files of the build without any point: " + ", ".join(absent)]

    out += ["", "not covered (file: lines, branch arms)"]
    out += [f"{name}: {', '.join(lines)}" for name, lines in sorted(missed.items())]
    stale = [rule for rule in rules if rule[4] not in used]
    if stale:
        out += ["", "exclusions that match no point: " +
                ", ".join(f"{opts.exclusions.name}:{rule[4]}" for rule in stale)]

    out += ["", "cover points of the test plan"]
    unhit = []
    ambiguous = []
    for name in points:
        count = user.get(name)
        state = "MISSING" if count is None else ("NOT HIT" if count == 0 else f"{count}")
        # a label used in two files would count the events of both
        if len(sources.get(name, ())) > 1:
            ambiguous.append(name)
            state = "AMBIGUOUS, in " + ", ".join(sorted(sources[name]))
        elif not count:
            unhit.append(name)
        out.append(f"  {name:48} {state}")

    failures = []
    if line_share < BAR:
        failures.append(f"line coverage {line_share:.1f}% below {BAR:.0f}%")
    if branch_share < BAR:
        failures.append(f"branch coverage {branch_share:.1f}% below {BAR:.0f}%")
    if unhit:
        failures.append("cover points not hit: " + ", ".join(unhit))
    if ambiguous:
        failures.append("cover point labels in more than one file: " + ", ".join(ambiguous))
    if stale:
        failures.append(f"{len(stale)} exclusions match no point")
    if absent:
        failures.append(f"{len(absent)} files of the build without coverage data")
    out += [""] + failures
    out.append(f"coverage: lines {line_share:.1f}%, branches {branch_share:.1f}%, "
               f"{len(points) - len(unhit) - len(ambiguous)} of {len(points)} cover points hit")
    text = "\n".join(out) + "\n"
    print(text, end="")
    if opts.out:
        opts.out.write_text(text)
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        sys.exit(1)
