#!/usr/bin/env python3
"""Write the induction top of a mutant proof: both copies on one shared set of registers."""
import json
import re
import sys


def wire_name(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def escaped(name):
    return name if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_]*", name) else f"\\{name} "


def port_wire(side, name):
    """Outer wire of an output port: a register's next value, or a unit output."""
    if name.endswith(".d"):
        return f"{side}_{wire_name(name[:-2])}_next"
    return f"{side}_port_{wire_name(name)}"


def constant(bits, keep):
    """Verilog literal with a one where keep holds for the reset bit, LSB first."""
    text = "".join("1" if keep(b) else "0" for b in reversed(bits))
    return f"{len(bits)}'b{text}"


def main():
    gold_json, gold_meta, gate_json, gate_meta, spec, out = sys.argv[1:7]
    ports = {
        "gold": json.load(open(gold_json))["modules"]["gold"]["ports"],
        "gate": json.load(open(gate_json))["modules"]["gate"]["ports"],
    }
    meta = {"gold": json.load(open(gold_meta)), "gate": json.load(open(gate_meta))}

    # PER-ROW SPECIFICATION
    # "// relax: REGEX" names registers kept apart in the two copies; other lines are copied.
    # "// group: NAME REGEX" joins the registers that REGEX names into gold_NAME and gate_NAME.
    relax = []
    groups = []
    body = []
    if spec != "-":
        for line in open(spec):
            match = re.match(r"\s*//\s*relax:\s*(\S+)", line)
            group = re.match(r"\s*//\s*group:\s*(\w+)\s+(\S+)", line)
            if match:
                relax.append(re.compile(match.group(1)))
            elif group:
                groups.append((group.group(1), re.compile(group.group(2))))
            else:
                body.append(line.rstrip("\n"))

    names = sorted(set(meta["gold"]) | set(meta["gate"]))
    shared = []
    apart = []
    for name in names:
        if any(p.fullmatch(name) for p in relax):
            apart.append(name)
        elif name in meta["gold"] and name in meta["gate"] and meta["gold"][name] == meta["gate"][name]:
            shared.append(name)
        else:
            sys.exit(f"wrap: register {name} differs between the copies and is not relaxed")
    for pattern in relax:
        if not any(pattern.fullmatch(n) for n in names):
            sys.exit(f"wrap: relax pattern {pattern.pattern} names no register")

    inputs = [n for n, p in ports["gold"].items() if p["direction"] == "input" and not n.endswith(".q")]
    outputs = [n for n, p in ports["gold"].items() if p["direction"] == "output" and not n.endswith(".d")]

    lines = ["module equiv_top ("]
    lines.append(",\n".join(
        f"    input wire [{len(ports['gold'][n]['bits']) - 1}:0] {wire_name(n)}" for n in inputs))
    lines.append(");")

    # REGISTERS
    # Reset is asynchronous and active low; a register shows its reset value while rst_ni is low.
    def register(prefix, name, width, reset, next_value):
        wire = f"{prefix}{wire_name(name)}"
        lines.append(f"  reg [{width - 1}:0] {wire}_state;")
        if all(b == "x" for b in reset):
            lines.append(f"  wire [{width - 1}:0] {wire} = {wire}_state;")
            lines.append(f"  always @(posedge clk) {wire}_state <= {next_value};")
            return
        value = constant(reset, lambda b: b == "1")
        if all(b in ("0", "1") for b in reset):
            lines.append(f"  wire [{width - 1}:0] {wire} = rst_ni ? {wire}_state : {value};")
            lines.append(f"  always @(posedge clk) {wire}_state <= rst_ni ? {next_value} : {value};")
            return
        mask = constant(reset, lambda b: b in ("0", "1"))
        lines.append(f"  wire [{width - 1}:0] {wire} = rst_ni ? {wire}_state"
                     f" : (({wire}_state & ~{mask}) | {value});")
        lines.append(f"  always @(posedge clk) {wire}_state <= rst_ni ? {next_value}"
                     f" : (({next_value} & ~{mask}) | {value});")

    for name in shared:
        entry = meta["gold"][name]
        register("reg_", name, entry["width"], entry["reset"], f"gold_{wire_name(name)}_next")
        lines.append(f"  wire [{entry['width'] - 1}:0] gold_{wire_name(name)} = reg_{wire_name(name)};")
        lines.append(f"  wire [{entry['width'] - 1}:0] gate_{wire_name(name)} = reg_{wire_name(name)};")
    for name in apart:
        for side in ("gold", "gate"):
            if name in meta[side]:
                entry = meta[side][name]
                register(f"{side}_", name, entry["width"], entry["reset"],
                         f"{side}_{wire_name(name)}_next")

    # whole-signal views of registers that are split into pieces, for the per-row assertions
    for side in ("gold", "gate"):
        owners = {}
        for name, entry in meta[side].items():
            if name != entry["owner"]:
                owners.setdefault(entry["owner"], []).append(name)
        for owner, pieces in sorted(owners.items()):
            width = meta[side][pieces[0]]["owner_width"]
            lines.append(f"  wire [{width - 1}:0] {side}_{wire_name(owner)};")
            for piece in pieces:
                low = meta[side][piece]["low"]
                high = low + meta[side][piece]["width"] - 1
                lines.append(f"  assign {side}_{wire_name(owner)}[{high}:{low}] = {side}_{wire_name(piece)};")

    for side in ("gold", "gate"):
        for name, port in ports[side].items():
            if port["direction"] == "output":
                lines.append(f"  wire [{len(port['bits']) - 1}:0] {port_wire(side, name)};")
        conns = [f"      .{escaped(n)}({wire_name(n)})" for n in inputs]
        for name, port in ports[side].items():
            if name.endswith(".q"):
                conns.append(f"      .{escaped(name)}({side}_{wire_name(name[:-2])})")
            elif port["direction"] == "output":
                conns.append(f"      .{escaped(name)}({port_wire(side, name)})")
        lines.append(f"  {side} u_{side} (\n" + ",\n".join(conns) + "\n  );")

    # RESET AND POWER-UP
    # Reset is held in the first cycle. Registers kept apart power up equal where both have them.
    lines.append("  reg first = 1'b1;")
    lines.append("  always @(posedge clk) first <= 1'b0;")
    lines.append("  always @* begin")
    lines.append("    if (first) begin")
    lines.append("      assume (!rst_ni);")
    for name in apart:
        if name in meta["gold"] and name in meta["gate"]:
            lines.append(f"      assume (gold_{wire_name(name)}_state == gate_{wire_name(name)}_state);")
    lines.append("    end")
    lines.append("    if (!first) cover (rst_ni);")
    lines.append("  end")

    # OUTPUTS AND NEXT VALUES AGREE
    # A shared register needs equal next values only where reset does not set them.
    lines.append("  always @* begin")
    for name in outputs:
        lines.append(f"    assert ({port_wire('gold', name)} == {port_wire('gate', name)});")
    for name in shared:
        reset = meta["gold"][name]["reset"]
        wire = wire_name(name)
        if all(b == "x" for b in reset):
            lines.append(f"    assert (gold_{wire}_next == gate_{wire}_next);")
        elif all(b in ("0", "1") for b in reset):
            lines.append(f"    assert (!rst_ni || (gold_{wire}_next == gate_{wire}_next));")
        else:
            mask = constant(reset, lambda b: b in ("0", "1"))
            lines.append(f"    assert (((gold_{wire}_next ^ gate_{wire}_next)"
                         f" & (rst_ni ? ~{len(reset)}'b0 : ~{mask})) == 0);")
    lines.append("  end")
    for group, pattern in groups:
        members = [n for n in names if pattern.fullmatch(n)]
        if not members:
            sys.exit(f"wrap: group {group} names no register")
        for side in ("gold", "gate"):
            joined = ", ".join(f"{side}_{wire_name(n)}" for n in members)
            lines.append(f"  wire [{sum(meta[side][n]['width'] for n in members) - 1}:0]"
                         f" {side}_{group} = {{{joined}}};")
    lines.extend(body)
    lines.append("endmodule")
    open(out, "w").write("\n".join(lines) + "\n")
    print(f"wrap: {len(shared)} registers shared, {len(apart)} kept apart: {' '.join(apart)}")


if __name__ == "__main__":
    main()
