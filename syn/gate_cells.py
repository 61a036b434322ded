#!/usr/bin/env python3
"""Print the standard cells of one gate instance by sub-unit from a yosys stat report."""
import re
import sys

MODULE = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$")
MACRO = re.compile(r"^\s+(\d+)\s+\S+\s+(RM_IHPSG13_\S+)$")
NAMES = {"mtm_gate_store": "store", "mtm_gate_check": "check", "mtm_gate_resolve": "resolve",
         "mtm_gate_exec": "exec", "mtm_gate_guard": "guard", "mtm_gate": "register window, glue"}


def main():
    cells = {}
    macros = {}
    module = None
    for line in open(sys.argv[1]):
        line = line.rstrip()
        match = MODULE.match(line)
        if match:
            module = match.group(1)
            continue
        if module is None or module == "design hierarchy":
            continue
        match = CELLS.match(line)
        if match:
            cells[module] = int(match.group(1))
        match = MACRO.match(line)
        if match:
            macros[module] = macros.get(module, 0) + int(match.group(1))
    if sorted(name.split("$")[0] for name in cells) != sorted(NAMES):
        sys.exit(f"stat report with modules {sorted(cells)}")
    total = 0
    for module, count in cells.items():
        count -= macros.get(module, 0)
        total += count
        print(f"{NAMES[module.split('$')[0]]:22} {count:7}")
    print(f"{'total':22} {total:7}")
    print(f"{'macros':22} {sum(macros.values()):7}")


if __name__ == "__main__":
    main()
