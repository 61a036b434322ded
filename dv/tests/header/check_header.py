#!/usr/bin/env python3
"""Compare the register addresses, named fields, reset values and counter indices of sw/mtm_regs.h
with the tables of doc/interface.rst."""
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

# register name in the specification -> header expression for port 0, entry 0
LOCAL = {
    "ID": "MTM_ID",
    "BUILD": "MTM_BUILD",
    "INGRESS_EN": "MTM_INGRESS_EN",
    "EGRESS_EN": "MTM_EGRESS_EN",
    "POOL_CFG": "MTM_POOL_CFG",
    "POOL_STATUS": "MTM_POOL_STATUS",
    "POOL_WATERMARK": "MTM_POOL_WATERMARK",
    "RING_CFG": "MTM_RING_CFG",
    "RING_STATUS": "MTM_RING_STATUS",
    "RING_WATERMARK": "MTM_RING_WATERMARK",
    "DESC_WATERMARK": "MTM_DESC_WATERMARK",
    "STREAM[s], s = 0 to 63": "MTM_STREAM(0)",
    "QUEUE_WATERMARK[q], q = 0 to 2N - 1": "MTM_QUEUE_WATERMARK(0)",
    "ingress counter i of port p": "MTM_ING_COUNTER(0, 0)",
    "egress counter i of port p": "MTM_EGR_COUNTER(0, 0)",
}
GATE = {
    "ENTRY[i], i = 0 to 63": "MTM_GATE_ENTRY(0, 0)",
    "BASE_LO": "MTM_GATE_BASE_LO(0)",
    "BASE_HI": "MTM_GATE_BASE_HI(0)",
    "CYCLE": "MTM_GATE_CYCLE(0)",
    "LENGTH": "MTM_GATE_LENGTH(0)",
    "CONTROL": "MTM_GATE_CONTROL(0)",
    "STATUS": "MTM_GATE_STATUS(0)",
    "ACT_BASE_LO": "MTM_GATE_ACT_BASE_LO(0)",
    "ACT_BASE_HI": "MTM_GATE_ACT_BASE_HI(0)",
    "ACT_CYCLE": "MTM_GATE_ACT_CYCLE(0)",
    "ACT_LENGTH": "MTM_GATE_ACT_LENGTH(0)",
    "ACT_WINDOW": "MTM_GATE_ACT_WINDOW(0)",
}
GATE_BASE = 0x8000

# reset values that the header names differently from MTM_<register>_RESET
RESET_NAMES = {"ID": "MTM_ID_VALUE"}

# a field written [h:l] NAME or [b] NAME in the local table
FIELD = re.compile(r"\[(\d+)(?::(\d+))?\]\s+([A-Z][A-Z0-9_]*)\b")


def table_rows(text, first_header):
    """Yield the cells of every row of the list tables whose first column header is given."""
    for block in re.split(r"\n\.\. list-table::", text)[1:]:
        block = re.split(r"\n\n(?=\S)", block)[0]
        rows = re.split(r"\n   \* - ", block)
        if len(rows) < 2 or re.split(r"\n     -", rows[1])[0].strip() != first_header:
            continue
        for row in rows[2:]:
            cells = [" ".join(c.split()) for c in re.split(r"\n     -(?: |$|(?=\n))", row)]
            if len(cells) >= 2:
                cells[0] = cells[0].split()[0]
                yield cells


def header_values(exprs, constants=()):
    """Evaluate header expressions, None for an expression whose macro is not defined. Enum
    constants cannot be tested by the preprocessor, so they are evaluated only when listed in
    constants."""
    source = '#include <stdio.h>\n#include "mtm_regs.h"\nint main(void) {\n'
    for expr in exprs:
        macro = expr.split("(")[0]
        if expr in constants:
            source += f'  printf("%u\\n", (unsigned)({expr}));\n'
        else:
            source += f'#ifdef {macro}\n  printf("%u\\n", (unsigned)({expr}));\n'
            source += f'#else\n  printf("-\\n");\n#endif\n'
    source += "  return 0;\n}\n"
    with tempfile.TemporaryDirectory() as tmp:
        src = Path(tmp) / "values.c"
        exe = Path(tmp) / "values"
        src.write_text(source)
        subprocess.run(["cc", "-Wall", "-Werror", "-I", str(ROOT / "sw"), "-o", str(exe), str(src)],
                       check=True)
        out = subprocess.run([str(exe)], check=True, capture_output=True, text=True).stdout
    return [None if v == "-" else int(v) for v in out.split()]


def local_checks(rows):
    """Yield (what, header expression, value) for the named fields and reset values."""
    for cells in rows:
        base = cells[1].split("[")[0]
        if not re.fullmatch(r"[A-Z][A-Z0-9_]*", base) or len(cells) < 5:
            continue
        reset = cells[3].replace("_", "")
        if re.fullmatch(r"0x[0-9A-Fa-f]+", reset) and int(reset, 16) != 0:
            name = RESET_NAMES.get(base, f"MTM_{base}_RESET")
            yield f"{base} reset", name, int(reset, 16)
        for high, low, field in FIELD.findall(cells[4]):
            if low == "":
                yield f"{base}.{field}", f"MTM_{base}_{field}", 1 << int(high)
            else:
                mask = ((1 << (int(high) + 1)) - 1) & ~((1 << int(low)) - 1)
                yield f"{base}.{field} mask", f"MTM_{base}_{field}_MASK", mask
                yield f"{base}.{field} shift", f"MTM_{base}_{field}_SHIFT", int(low)


def counter_checks(text):
    """Yield (what, enum constant, index) from the counter index table."""
    for cells in table_rows(text, "i"):
        for prefix, name in zip(("MTM_ING_", "MTM_EGR_"), cells[1:3]):
            if name:
                yield f"counter {name}", prefix + name.upper(), int(cells[0])


def main():
    text = (ROOT / "doc" / "interface.rst").read_text()
    spec = {}
    local_rows = list(table_rows(text, "Address"))
    for cells in local_rows:
        spec[("local", cells[1])] = int(cells[0], 16)
    for cells in table_rows(text, "Offset"):
        spec[("gate", cells[1])] = GATE_BASE + int(cells[0], 16)
    wanted = [("local", n, e) for n, e in LOCAL.items()] + [("gate", n, e) for n, e in GATE.items()]
    errors = 0
    missing = [(k, n) for k, n, _ in wanted if (k, n) not in spec]
    for kind, name in missing:
        print(f"register {name} not found in the specification tables")
        errors += 1
    extra = set(spec) - {(k, n) for k, n, _ in wanted}
    for kind, name in sorted(extra):
        print(f"register {name} of the specification has no header check")
        errors += 1
    fields = list(local_checks(local_rows))

    # counter indices, both ways
    counters = list(counter_checks(text))
    if not counters:
        print("counter index table not found in the specification")
        errors += 1
    header = (ROOT / "sw" / "mtm_regs.h").read_text()
    enums = set()
    for block in re.findall(r"enum mtm_(?:ing|egr)_counter \{(.*?)\}", header, re.S):
        enums |= set(re.findall(r"\b(MTM_(?:ING|EGR)_\w+)\s*=", block))
    for name in sorted(enums - {c for _, c, _ in counters}):
        print(f"{name} of the header is not in the counter index table")
        errors += 1
    for what, name, _ in counters:
        if name not in enums:
            print(f"{what}: {name} is not in the header's counter enums")
            errors += 1
    fields += [c for c in counters if c[1] in enums]

    values = header_values([e for _, _, e in wanted] + [e for _, e, _ in fields], enums)
    for (kind, name, expr), value in zip(wanted, values):
        if value is None:
            print(f"{name}: {expr} is not defined in the header")
            errors += 1
        elif (kind, name) in spec and spec[(kind, name)] != value:
            print(f"{name}: specification 0x{spec[(kind, name)]:04X}, header {expr} = 0x{value:04X}")
            errors += 1
    for (what, expr, expected), value in zip(fields, values[len(wanted):]):
        if value is None:
            print(f"{what}: {expr} is not defined in the header")
            errors += 1
        elif value != expected:
            print(f"{what}: specification 0x{expected:08X}, header {expr} = 0x{value:08X}")
            errors += 1
    print(f"{len(wanted)} registers and {len(fields)} field, reset and counter values compared, "
          f"{errors} mismatches")
    print("PASS" if errors == 0 else "FAIL")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
