#!/usr/bin/env python3
"""Write a top for a Yosys miter that holds reset low in the first cycle."""
import json
import sys

netlist, module, out = sys.argv[1:4]
ports = json.load(open(netlist))["modules"][module]["ports"]
lines = ["module equiv_top ("]
decl = []
for name, port in ports.items():
    if port["direction"] != "input":
        continue
    width = len(port["bits"])
    decl.append(f"    input wire [{width - 1}:0] {name}")
lines.append(",\n".join(decl))
lines.append(");")
lines.append("  initial assume (!in_rst_ni);")
conns = ",\n".join(f"      .{n}({n})" for n, p in ports.items() if p["direction"] == "input")
lines.append(f"  {module} u_miter (\n{conns}\n  );")
lines.append("endmodule")
open(out, "w").write("\n".join(lines) + "\n")
