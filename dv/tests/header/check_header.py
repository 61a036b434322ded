#!/usr/bin/env python3
"""Compare the register addresses of sw/mtm_regs.h with the tables of doc/interface.rst."""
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
    "STREAM[s], s = 0 to 63": "MTM_STREAM(0)",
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


def table_rows(text, first_header):
    """Yield (address, name) from list tables whose first column header is given."""
    for block in re.split(r"\n\.\. list-table::", text)[1:]:
        rows = re.split(r"\n   \* - ", block)
        if len(rows) < 2 or not rows[1].startswith(first_header):
            continue
        for row in rows[2:]:
            cells = [c.strip() for c in re.split(r"\n     - ", row)]
            if len(cells) >= 2:
                yield cells[0].split()[0], " ".join(cells[1].split())


def header_values(exprs):
    source = '#include <stdio.h>\n#include "mtm_regs.h"\nint main(void) {\n'
    for expr in exprs:
        source += f'  printf("%u\\n", (unsigned)({expr}));\n'
    source += "  return 0;\n}\n"
    with tempfile.TemporaryDirectory() as tmp:
        src = Path(tmp) / "values.c"
        exe = Path(tmp) / "values"
        src.write_text(source)
        subprocess.run(["cc", "-Wall", "-Werror", "-I", str(ROOT / "sw"), "-o", str(exe), str(src)],
                       check=True)
        out = subprocess.run([str(exe)], check=True, capture_output=True, text=True).stdout
    return [int(v) for v in out.split()]


def main():
    text = (ROOT / "doc" / "interface.rst").read_text()
    spec = {}
    for address, name in table_rows(text, "Address"):
        spec[("local", name)] = int(address, 16)
    for offset, name in table_rows(text, "Offset"):
        spec[("gate", name)] = GATE_BASE + int(offset, 16)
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
    values = header_values([e for _, _, e in wanted])
    for (kind, name, expr), value in zip(wanted, values):
        if (kind, name) in spec and spec[(kind, name)] != value:
            print(f"{name}: specification 0x{spec[(kind, name)]:04X}, header {expr} = 0x{value:04X}")
            errors += 1
    print(f"{len(wanted)} registers compared, {errors} mismatches")
    print("PASS" if errors == 0 else "FAIL")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
