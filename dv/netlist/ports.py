#!/usr/bin/env python3
"""Write the port widths of mtm_top in a netlist as Verilog defines, W_<port> <bits>."""
import re
import sys

netlist, out = sys.argv[1], sys.argv[2]
text = open(netlist).read()
top = re.search(r"^module mtm_top\b.*?^endmodule", text, re.S | re.M)
if not top:
    sys.exit(f"ports: no module mtm_top in {netlist}")
widths = {}
for kind, msb, lsb, name in re.findall(
        r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", top.group(0), re.M):
    widths[name] = int(msb) - int(lsb) + 1 if msb else 1
if "clk_i" not in widths or "pready_o" not in widths:
    sys.exit(f"ports: port declarations of mtm_top not found in {netlist}")
with open(out, "w") as f:
    for name, bits in widths.items():
        f.write(f"`define W_{name} {bits}\n")
