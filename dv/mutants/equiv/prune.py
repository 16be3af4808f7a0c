#!/usr/bin/env python3
"""Drop assertions that the merge of the two copies has made constant true."""
import json
import sys

netlist, module, out = sys.argv[1:4]
design = json.load(open(netlist))
cells = design["modules"][module]["cells"]
dropped = 0
for name, cell in list(cells.items()):
    if cell["type"] != "$check" or cell["parameters"]["FLAVOR"] != "assert":
        continue
    if cell["connections"]["A"] == ["1"] or cell["connections"]["EN"] == ["0"]:
        del cells[name]
        dropped += 1
left = sum(1 for c in cells.values() if c["type"] == "$check" and c["parameters"]["FLAVOR"] == "assert")
json.dump(design, open(out, "w"))
print(f"prune: {dropped} assertions hold by construction, {left} left for the solver")
