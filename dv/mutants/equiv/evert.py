#!/usr/bin/env python3
"""Turn every register of a flattened netlist into an input (its value) and an output (its next value)."""
import json
import sys

PLAIN = "$dff"
RESET = ("$adff", "$aldff")


def bit_key(name):
    # prefer written names over generated ones, register names over the ports they drive, then
    # the shortest
    return (name.startswith("$"), not name.endswith("_q"), name.count("$"), len(name), name)


def main():
    netlist, module, reset_port, out, meta_out = sys.argv[1:6]
    design = json.load(open(netlist))
    body = design["modules"][module]
    reset_bit = body["ports"][reset_port]["bits"][0]

    # OWNER OF EACH REGISTER BIT
    owner = {}
    for name in sorted(body["netnames"], key=bit_key):
        for index, bit in enumerate(body["netnames"][name]["bits"]):
            if isinstance(bit, int) and bit not in owner:
                owner[bit] = (name, index)

    registers = {}
    for cell_name, cell in list(body["cells"].items()):
        kind = cell["type"]
        if kind not in (PLAIN,) + RESET:
            if kind.startswith("$") and ("dff" in kind or "latch" in kind or kind.startswith("$sr")):
                sys.exit(f"evert: {cell_name} is a {kind}, which is not handled")
            continue
        params = cell["parameters"]
        if int(params.get("CLK_POLARITY", "1"), 2) != 1:
            sys.exit(f"evert: {cell_name} is clocked on the falling edge")
        conn = cell["connections"]
        width = len(conn["Q"])
        if kind == PLAIN:
            values = ["x"] * width
        else:
            reset_pin = conn["ARST"] if kind == "$adff" else conn["ALOAD"]
            polarity = params["ARST_POLARITY"] if kind == "$adff" else params["ALOAD_POLARITY"]
            if reset_pin != [reset_bit] or int(polarity, 2) != 0:
                sys.exit(f"evert: {cell_name} has an asynchronous input other than {reset_port}")
            if kind == "$adff":
                value = params["ARST_VALUE"]
                values = list(reversed(value.rjust(width, "0")))
            else:
                values = conn["AD"]
                if any(isinstance(v, int) for v in values):
                    sys.exit(f"evert: {cell_name} loads a signal on reset")
        # one piece per cell and owner run, named by the owner's bit range when it is not whole
        runs = {}
        for k in range(width):
            name, index = owner[conn["Q"][k]]
            runs.setdefault(name, []).append((index, conn["Q"][k], conn["D"][k], values[k]))
        for name, bits in runs.items():
            bits.sort()
            start = 0
            for k in range(1, len(bits) + 1):
                if k == len(bits) or bits[k][0] != bits[k - 1][0] + 1:
                    run = bits[start:k]
                    low, high = run[0][0], run[-1][0]
                    full = len(body["netnames"][name]["bits"])
                    # A port with a generated name ("$...") stays private in Yosys, where the
                    # Verilog tops cannot connect it, and would read as a free value there. A
                    # ROM's read register has only such a name, so the "$" is dropped. A read
                    # register that memory_dff names after its memory ("$\\name$rdreg...") also
                    # loses the backslash, which would otherwise stay in the port's name.
                    label = name.lstrip("$").lstrip("\\")
                    piece = label if (low, high) == (0, full - 1) else f"{label}[{high}:{low}]"
                    if piece in registers:
                        sys.exit(f"evert: {piece} is driven by two cells")
                    registers[piece] = {"owner": label, "low": low, "owner_width": full, "bits": run}
                    start = k
        del body["cells"][cell_name]

    # PORTS
    meta = {}
    for piece in sorted(registers):
        entry = registers[piece]
        run = entry["bits"]
        body["ports"][f"{piece}.q"] = {"direction": "input", "bits": [b[1] for b in run]}
        body["ports"][f"{piece}.d"] = {"direction": "output", "bits": [b[2] for b in run]}
        meta[piece] = {
            "width": len(run),
            "reset": [b[3] for b in run],
            "owner": entry["owner"],
            "low": entry["low"],
            "owner_width": entry["owner_width"],
        }
    json.dump(design, open(out, "w"))
    json.dump(meta, open(meta_out, "w"), indent=1)
    print(f"evert: {len(meta)} registers, {sum(m['width'] for m in meta.values())} bits")


if __name__ == "__main__":
    main()
