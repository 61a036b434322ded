#!/usr/bin/env python3
"""Draw the mutant lines of the units with shuf and give each the first fault that applies."""
import argparse
import re
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent

UNITS = {
    "bankarray": ["rtl/mtm_bankarray.sv", "rtl/mtm_sram_sp.sv", "rtl/mtm_sram_2p.sv"],
    "egress": sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("rtl/mtm_egress*.sv")),
    "gate": sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("rtl/mtm_gate*.sv")),
    "ingress": sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("rtl/mtm_ingress*.sv")),
    "pool": ["rtl/mtm_pool.sv"],
    "regs": sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("rtl/mtm_regs*.sv")),
    "reserve": sorted(str(p.relative_to(ROOT)) for p in ROOT.glob("rtl/mtm_reserve*.sv")),
}
CONTROL_LINES = 15
DATA_LINES = 15
# each unit gets this many lines of each class, and the rest of each class goes to the units
# with the most candidates of that class
PER_UNIT = 2
RANDOM_SOURCE = b"montuno\n" * (1 << 17)

DECLARATION = re.compile(
    r"^(input|output|inout|logic|wire|reg|bit|byte|int|integer|genvar|localparam|parameter|"
    r"typedef|import|function|endfunction|task|endtask|package|endpackage|endmodule|"
    r"\w+_[te])\b")
CONTROL_WORDS = {"valid", "ready", "en", "enable", "we", "req", "grant", "ack", "busy", "stall",
                 "stop", "start", "done", "full", "empty", "push", "pop", "fire", "take", "state",
                 "open", "close", "hold", "set", "clear", "flush", "drop", "accept", "refuse",
                 "last", "first", "hit", "found", "live", "pending", "wait", "idle", "step"}
ASSIGN_LHS = re.compile(r"^(?:assign\s+)?([A-Za-z_][\w.\[\]: +-]*?)\s*(?:<=|=)[^=]")


# fault operators, tried in this order

def sub_first(pattern, replace):
    def apply(text):
        match = re.search(pattern, text)
        if not match:
            return None
        return text[:match.start()] + match.expand(replace) + text[match.end():]
    return apply


# a non-blocking assignment is not a compare
NON_BLOCKING = re.compile(r"^\s*[\w.\[\]:+\- ]*?\s<=\s")


def compare(text):
    nba = NON_BLOCKING.match(text)
    start = nba.end() if nba else 0
    for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", text[start:]):
        old = match.group(1)
        new = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}[old]
        where = start + match.start()
        return text[:where] + new + text[where + len(old):]
    return None


def ternary(text):
    """Swap the arms of the first conditional operator whose arms end on this line."""
    question = text.find("?")
    if question < 0:
        return None
    depth = 0
    colon = None
    for index in range(question + 1, len(text)):
        char = text[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                end = index
                break
            depth -= 1
        elif char == "?" and depth == 0:
            return None
        elif char == ":" and depth == 0 and colon is None:
            colon = index
        elif char in ",;" and depth == 0:
            end = index
            break
    else:
        end = len(text)
    if colon is None:
        return None
    first = text[question + 1:colon].strip()
    second = text[colon + 1:end].strip()
    if not first or not second or first == second:
        return None
    return f"{text[:question + 1]} {second} : {first}{text[end:]}"


def index(text):
    match = re.search(r"\[(\w+)\s*-\s*1\]", text)
    if match:
        return text[:match.start()] + f"[{match.group(1)}-2]" + text[match.end():]
    match = re.search(r"\[(\d+)\]", text)
    if match:
        value = int(match.group(1))
        value = value - 1 if value > 0 else value + 1
        return text[:match.start()] + f"[{value}]" + text[match.end():]
    return None


def flip_bit(text):
    match = re.search(r"1'b([01])", text)
    if not match:
        return None
    return text[:match.start()] + ("1'b0" if match.group(1) == "1" else "1'b1") + text[match.end():]


# variables of an enum type in the file at hand, which '0 cannot be assigned to
ENUM_VARIABLES = set()


def stuck(text):
    match = re.match(r"^(\s*(?:assign\s+)?[\w.\[\]:+\- ]*?\s(?:<=|=)\s)(.+?);$", text)
    if not match or re.fullmatch(r"'[01]|\d+'[bdh][0-9a-fA-F_]+|\d+", match.group(2)):
        return None
    target = re.sub(r"^\s*(assign\s+)?(\w+\s*:\s*)?", "", match.group(1))
    if re.match(r"\w+", target).group(0) in ENUM_VARIABLES:
        return None
    return f"{match.group(1)}'0;"


def arithmetic(sign):
    """Make the first +1 or -1 outside an index or a part select +0."""
    # a width in a cast or a replication count is not arithmetic
    pattern = re.compile(rf"({re.escape(sign)}\s*(?:\w+'\()?(?:1'b)?)1\b(?!\s*\)\s*['{{])")

    def apply(text):
        for match in pattern.finditer(text):
            before = text[:match.start()]
            if before.count("[") == before.count("]"):
                return before + match.group(1) + "0" + text[match.end():]
        return None
    return apply


OPERATORS = [
    ("eq", sub_first(r"==", "!=")),
    ("ne", sub_first(r"!=", "==")),
    ("and", sub_first(r"&&", "||")),
    ("or", sub_first(r"\|\|", "&&")),
    ("compare", compare),
    ("not", sub_first(r"!(?!=)\s*", "")),
    ("plus_one", arithmetic("+")),
    ("minus_one", arithmetic("-")),
    ("ternary", ternary),
    ("const", flip_bit),
    ("index", index),
    ("stuck", stuck),
]


def first_fault(text):
    for name, operator in OPERATORS:
        new = operator(text)
        if new is not None and new != text:
            return name, new
    return None


def is_control(code):
    nba = NON_BLOCKING.match(code)
    if nba:
        code = code[:nba.end() - 3] + " = " + code[nba.end():]
    if re.search(r"\b(if|case|unique|priority)\b|\?|==|!=|&&|\|\||!|(?<![<>=!])[<>](?![<>=])|[<>]=",
                 code):
        return True
    lhs = ASSIGN_LHS.match(code)
    if lhs:
        name = re.split(r"[.\[]", lhs.group(1).strip())[-1 if "." in lhs.group(1) else 0]
        words = set(re.sub(r"_(d|q|o|i|n|ni)$", "", name).split("_"))
        return bool(words & CONTROL_WORDS)
    return False


def candidates(path):
    """Yield (line number, text, class, operator, new text) for each line that can take a fault."""
    lines = (ROOT / path).read_text().splitlines()
    ENUM_VARIABLES.clear()
    for line in lines:
        declared = re.match(r"\s*\w+_e\s+(?:\[[^\]]*\]\s*)*([\w\s,]+);", line)
        if declared:
            ENUM_VARIABLES.update(name.strip() for name in declared.group(1).split(","))

    # elaboration checks: the generate condition in front of each $error
    skip = set()
    for number, line in enumerate(lines, 1):
        if re.match(r"\s*\$(error|fatal)\b", line):
            start = number - 1
            while start > 1 and not re.match(r"\s*if\s*\(", lines[start - 1]):
                start -= 1
            skip.update(range(start, number + 1))

    conditional = 0
    header = False
    macro_depth = 0
    for number, line in enumerate(lines, 1):
        code = line.split("//", 1)[0].rstrip()
        stripped = code.strip()

        if number in skip:
            continue

        # assertion macros, also where they run over several lines
        if macro_depth or re.match(r"`MTM_", stripped):
            macro_depth += stripped.count("(") - stripped.count(")")
            continue
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            conditional += 1
            continue
        if stripped.startswith("`endif"):
            conditional -= 1
            continue
        # simulation builds leave out synthesis branches, and simulation-only code feeds checks
        if conditional or not stripped or stripped.startswith(("`", "/*", "*")):
            continue
        if re.match(r"module\b", stripped):
            header = True
        if header:
            header = not stripped.endswith(");")
            continue
        if DECLARATION.match(stripped) or re.match(r"\w+\s*:\s*assert\b", stripped):
            continue
        # a loop header only unrolls the lines below it
        if re.match(r"for\s*\(", stripped):
            continue
        fault = first_fault(code)
        if fault is None:
            continue
        kind = "control" if is_control(stripped) else "data"
        yield number, stripped, kind, fault[0], fault[1].strip()


def shuf(rows, count, source):
    if count <= 0:
        return []
    keys = [f"{path}:{number}" for path, number, *_ in rows]
    drawn = subprocess.run(["shuf", f"--random-source={source}", "-n", str(count)],
                           input="\n".join(keys) + "\n", text=True, stdout=subprocess.PIPE,
                           check=True).stdout.split()
    by_key = dict(zip(keys, rows))
    return [by_key[key] for key in drawn]


def unit_test(unit, path):
    """The unit's own testbench if it builds the file, else the smallest unit testbench that does."""
    users = []
    for files in sorted((ROOT / "dv" / "unit").glob("*/files.f")):
        listed = files.read_text().split()
        if path in listed:
            users.append((files.parent.name != unit, len(listed), f"unit_{files.parent.name}"))
    if not users:
        sys.exit(f"no unit testbench builds {path}")
    return min(users)[2]


def add_rows(path, pools, unit, kind, count):
    """Append rows for one unit and class; lines of rows that left the table stay excluded."""
    text = path.read_text()
    used = set(re.findall(r"(rtl/\S+?\.sv)\t(\d+)\t", text))
    used |= set(re.findall(r"(rtl/\S+?\.sv):(\d+)", text))
    rows = [row for row in pools.get((unit, kind), []) if (row[0], str(row[1])) not in used]
    numbers = [int(number) for number in re.findall(r"^#? ?m(\d+)\b", text, re.M)]
    with tempfile.NamedTemporaryFile(prefix="mtm_shuf_") as source:
        source.write(RANDOM_SOURCE)
        source.flush()
        drawn = shuf(rows, count, source.name)
    commit = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", "HEAD"],
                            stdout=subprocess.PIPE, text=True, check=True).stdout.strip()
    with open(path, "a") as out:
        out.write(f"# added by dv/mutants/draw.py --add {unit} {kind} {count} "
                  f"from the RTL of commit {commit}\n")
        for offset, (file, number, old, operator, new) in enumerate(drawn, 1):
            fields = (unit, file, number, kind, operator, old, new, unit_test(unit, file))
            out.write(f"m{max(numbers) + offset:02d}\t" + "\t".join(map(str, fields)) + "\n")
    print(f"{len(drawn)} rows added to {path}")
    return 0


def changed_lines(commit, path):
    """Line numbers of path that were added or changed since commit."""
    diff = subprocess.run(["git", "-C", str(ROOT), "diff", "-U0", f"{commit}..HEAD", "--", path],
                          stdout=subprocess.PIPE, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def add_since(path, pools, commit, skip, count):
    """Append count rows, half of each class, on lines added or changed since commit."""
    text = path.read_text()
    used = set(re.findall(r"(rtl/\S+?\.sv)\t(\d+)\t", text))
    numbers = [int(number) for number in re.findall(r"^#? ?m(\d+)\b", text, re.M)]
    changed = {}
    drawn = []
    with tempfile.NamedTemporaryFile(prefix="mtm_shuf_") as source:
        source.write(RANDOM_SOURCE)
        source.flush()
        for kind, share in (("control", count - count // 2), ("data", count // 2)):
            rows = []
            for unit in UNITS:
                for row in pools.get((unit, kind), []):
                    file, number = row[0], row[1]
                    if file in skip or (file, str(number)) in used:
                        continue
                    if file not in changed:
                        changed[file] = changed_lines(commit, file)
                    if number in changed[file]:
                        rows.append((file, number, unit, kind) + row[2:])
            for file, number, unit, kind, old, operator, new in shuf(rows, share, source.name):
                drawn.append((unit, file, number, kind, operator, old, new, unit_test(unit, file)))
    head = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", "HEAD"],
                          stdout=subprocess.PIPE, text=True, check=True).stdout.strip()
    left_out = " without " + " ".join(sorted(skip)) if skip else ""
    with open(path, "a") as out:
        out.write(f"# added by dv/mutants/draw.py --since {commit} {count} from the lines changed "
                  f"between commit {commit} and commit {head}{left_out}\n")
        for offset, fields in enumerate(drawn, 1):
            out.write(f"m{max(numbers) + offset:02d}\t" + "\t".join(map(str, fields)) + "\n")
    print(f"{len(drawn)} rows added to {path}")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, default=HERE / "table.tsv")
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    parser.add_argument("--add", nargs=3, metavar=("UNIT", "CLASS", "COUNT"),
                        help="append rows of one unit and class, on lines the table never held")
    parser.add_argument("--since", nargs=2, metavar=("COMMIT", "COUNT"),
                        help="append COUNT rows, half of them control, on lines changed since COMMIT")
    parser.add_argument("--skip", nargs="+", default=[], metavar="FILE",
                        help="with --since, files whose lines are not drawn")
    opts = parser.parse_args()

    pools = {}
    for unit, paths in UNITS.items():
        for path in paths:
            for number, text, kind, operator, new in candidates(path):
                pools.setdefault((unit, kind), []).append((path, number, text, operator, new))
    if opts.list:
        for (unit, kind), rows in sorted(pools.items()):
            for path, number, text, operator, new in rows:
                print(f"{unit}\t{kind}\t{path}:{number}\t{operator}\t{text}")
        return 0
    if opts.since:
        return add_since(opts.out, pools, opts.since[0], set(opts.skip), int(opts.since[1]))
    if opts.add:
        return add_rows(opts.out, pools, opts.add[0], opts.add[1], int(opts.add[2]))
    if opts.out.exists():
        sys.exit(f"{opts.out} exists; rows are never drawn again, only added")

    quota = {}
    for kind, total in (("control", CONTROL_LINES), ("data", DATA_LINES)):
        for unit in UNITS:
            quota[unit, kind] = PER_UNIT
        extra = total - PER_UNIT * len(UNITS)
        largest = sorted(UNITS, key=lambda unit: (-len(pools.get((unit, kind), [])), unit))
        for unit in largest[:extra]:
            quota[unit, kind] += 1

    table = []
    with tempfile.NamedTemporaryFile(prefix="mtm_shuf_") as source:
        source.write(RANDOM_SOURCE)
        source.flush()
        for unit in UNITS:
            for kind in ("control", "data"):
                rows = pools.get((unit, kind), [])
                if len(rows) < quota[unit, kind]:
                    sys.exit(f"{unit}: {len(rows)} {kind} candidates, {quota[unit, kind]} needed")
                for path, number, text, operator, new in shuf(rows, quota[unit, kind], source.name):
                    table.append((unit, path, number, kind, operator, text, new,
                                  unit_test(unit, path)))

    commit = subprocess.run(["git", "-C", str(ROOT), "rev-parse", "--short", "HEAD"],
                            stdout=subprocess.PIPE, text=True, check=True).stdout.strip()
    with open(opts.out, "w") as out:
        out.write("# Deliberate test bugs: each row is a one-line fault for a copy of the RTL, "
                  "never for the product.\n")
        out.write(f"# Drawn by dv/mutants/draw.py from the RTL of commit {commit}. "
                  "Rows are only added, never drawn again.\n")
        out.write("id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\n")
        for number, row in enumerate(table, 1):
            out.write(f"m{number:02d}\t" + "\t".join(str(field) for field in row) + "\n")
    print(f"{len(table)} rows written to {opts.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
