#!/usr/bin/env python3
"""Write the tops of a mutant proof, with both copies on one shared set of registers."""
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


def write_top(path, text):
    """Write a generated top with implicit nets turned off, so that a misspelled name fails."""
    with open(path, "w") as handle:
        handle.write("`default_nettype none\n" + text)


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
    # "// case: EXPR" says that the registers kept apart can differ only where EXPR holds, so the
    # step is split in two: apart under EXPR, and merged into one register elsewhere.
    # "// induction-case: EXPR COUNT" splits the induction step by the value of EXPR in the first
    # cycle, 0 to COUNT - 1, so that each task sees fixed equalities between the copies.
    # "// split: REGEX WIDTH" cuts the registers that REGEX names into pieces of WIDTH bits, named
    # NAME[HIGH:LOW], so that only some pieces need be kept apart.
    relax = []
    groups = []
    splits = []
    cases = []
    induction_case = None
    body = []
    if spec != "-":
        for line in open(spec):
            match = re.match(r"\s*//\s*relax:\s*(\S+)", line)
            group = re.match(r"\s*//\s*group:\s*(\w+)\s+(\S+)", line)
            split = re.match(r"\s*//\s*split:\s*(\S+)\s+(\d+)", line)
            case = re.match(r"\s*//\s*case:\s*(.+?)\s*$", line)
            induction = re.match(r"\s*//\s*induction-case:\s*(\S+)\s+(\d+)", line)
            if match:
                relax.append(re.compile(match.group(1)))
            elif group:
                groups.append((group.group(1), re.compile(group.group(2))))
            elif split:
                splits.append((re.compile(split.group(1)), int(split.group(2))))
            elif case:
                cases.append(case.group(1))
            elif induction:
                induction_case = (induction.group(1), int(induction.group(2)))
            else:
                body.append(line.rstrip("\n"))

    parent = {}
    for pattern, size in splits:
        for side in ("gold", "gate"):
            for name in [n for n in meta[side] if pattern.fullmatch(n)]:
                entry = meta[side].pop(name)
                if name != entry["owner"] or entry["width"] % size:
                    sys.exit(f"wrap: {name} cannot be cut into pieces of {size} bits")
                for low in range(0, entry["width"], size):
                    piece = f"{name}[{low + size - 1}:{low}]"
                    meta[side][piece] = {"width": size, "reset": entry["reset"][low:low + size],
                                         "owner": name, "low": low, "owner_width": entry["width"]}
                    parent[piece] = (name, low + size - 1, low)

    def next_of(side, name):
        if name in parent:
            whole, high, low = parent[name]
            return f"{side}_{wire_name(whole)}_next[{high}:{low}]"
        return f"{side}_{wire_name(name)}_next"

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

    def emit(shared, apart):
        """Both copies on the shared registers, with the registers kept apart held per copy."""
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
            register("reg_", name, entry["width"], entry["reset"], next_of("gold", name))
            lines.append(f"  wire [{entry['width'] - 1}:0] gold_{wire_name(name)} = reg_{wire_name(name)};")
            lines.append(f"  wire [{entry['width'] - 1}:0] gate_{wire_name(name)} = reg_{wire_name(name)};")
        for name in apart:
            for side in ("gold", "gate"):
                if name in meta[side]:
                    entry = meta[side][name]
                    register(f"{side}_", name, entry["width"], entry["reset"], next_of(side, name))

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

        for group, pattern in groups:
            members = [n for n in names if pattern.fullmatch(n)]
            if not members:
                sys.exit(f"wrap: group {group} names no register")
            for side in ("gold", "gate"):
                joined = ", ".join(f"{side}_{wire_name(n)}" for n in members)
                lines.append(f"  wire [{sum(meta[side][n]['width'] for n in members) - 1}:0]"
                             f" {side}_{group} = {{{joined}}};")
        return lines

    common = emit(shared, apart)

    # INVARIANT TOP
    # The row's own assertions by induction from reset. Reset is held in the first cycle, and
    # registers kept apart power up equal where both copies have them.
    lines = common + ["  reg first = 1'b1;", "  always @(posedge clk) first <= 1'b0;",
                      "  always @* begin", "    if (first) begin", "      assume (!rst_ni);"]
    for name in apart:
        if name in meta["gold"] and name in meta["gate"]:
            lines.append(f"      assume (gold_{wire_name(name)}_state == gate_{wire_name(name)}_state);")
    lines += ["    end", "    if (!first) cover (rst_ni);", "  end"]
    lines += body + ["endmodule"]
    write_top(out + "_inv.sv", "\n".join(lines).replace("module equiv_top", "module equiv_inv", 1) + "\n")

    # INDUCTION TOP
    # One cycle from any state that meets the row's assertions, for one value of the case
    # expression, which the task sets on case_value; the assertions must hold again after it.
    if induction_case:
        expression, count = induction_case
        width = max(1, (count - 1).bit_length())
        lines = common + ["  reg started = 1'b0;", "  always @(posedge clk) started <= 1'b1;",
                          "  reg first;"]
        lines += [re.sub(r"\bassert\s*\((.*)\);",
                         r"begin if (started) assert (\1); else assume (\1); end", line)
                  for line in body]
        # After the body, so that the expression may name the row's own ghost registers. Both sides
        # are offset by one because Yosys turns a comparison with zero into a reduction, which the
        # solver does not take as a substitution, and case 0 then runs far slower than the others.
        lines.append(f"  wire [{width - 1}:0] case_bits = {expression};")
        lines.append(f"  always @* if (!started) assume ({{1'b0, case_bits}} + 1'b1 == {{1'b0, case_value}} + 1'b1);")
        lines.append("endmodule")
        text = "\n".join(lines).replace(
            "module equiv_top (\n", f"module equiv_ind (\n    input wire [{width - 1}:0] case_value,\n", 1)
        write_top(out + "_ind.sv", text + "\n")
        open(out + "_ind.count", "w").write(f"{count} {width}\n")

    # STEP TOP
    # In any state that meets the row's assertions, now assumed, both copies give the same outputs
    # and the same next value of every shared register. A shared register needs equal next values
    # only where reset does not set them.
    def step(shared, apart, condition):
        lines = emit(shared, apart) + ["  reg first;"]
        lines += [re.sub(r"\bassert\b", "assume", line) for line in body]
        lines.append("  always @* begin")
        if condition:
            lines.append(f"    assume ({condition});")
        for name in outputs:
            lines.append(f"    assert ({port_wire('gold', name)} == {port_wire('gate', name)});")
        for name in shared:
            reset = meta["gold"][name]["reset"]
            gold_next, gate_next = next_of("gold", name), next_of("gate", name)
            if all(b == "x" for b in reset):
                lines.append(f"    assert ({gold_next} == {gate_next});")
            elif all(b in ("0", "1") for b in reset):
                lines.append(f"    assert (!rst_ni || ({gold_next} == {gate_next}));")
            else:
                mask = constant(reset, lambda b: b in ("0", "1"))
                lines.append(f"    assert ((({gold_next} ^ {gate_next})"
                             f" & (rst_ni ? ~{len(reset)}'b0 : ~{mask})) == 0);")
        lines += ["  end", "endmodule"]
        return "\n".join(lines) + "\n"

    # Out of reset and outside the case, the row's assertions make the registers kept apart equal,
    # so one register stands for both.
    if cases:
        condition = " || ".join(f"({c})" for c in cases)
        text = step(shared, apart, f"!rst_ni || {condition}")
        merged = step(sorted(shared + [n for n in apart if n in meta["gold"] and n in meta["gate"]]),
                      [], f"rst_ni && !({condition})")
        write_top(out + "_merged.sv", merged.replace("module equiv_top", "module equiv_merged", 1))
    else:
        text = step(shared, apart, "")
    write_top(out + "_step.sv", text.replace("module equiv_top", "module equiv_step", 1))
    print(f"wrap: {len(shared)} registers shared, {len(apart)} kept apart")


if __name__ == "__main__":
    main()
