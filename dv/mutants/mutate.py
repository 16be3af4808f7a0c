#!/usr/bin/env python3
"""Candidate lines, fault operators and the mutant table for draw.sh and run.sh."""
import csv
import re
import sys

TABLE_NOTE = ("# Deliberate test bugs. run.sh applies each row to a copy of the RTL under "
              "build/mutants/, never to the product.")
FIELDS = ["id", "file", "line", "class", "operator", "old", "new", "test"]

# fixed operator list: name, pattern, replacement; the first match on the line is replaced
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("add_to_sub", r" \+ ", " - "),
    ("sub_to_add", r" - ", " + "),
    ("lt_to_le", r" < ", " <= "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("bitand_to_or", r" & ", " | "),
    ("bitor_to_and", r" \| ", " & "),
    ("drop_invert", r"~", ""),
    ("fill_zero_to_one", r"'0\b", "'1"),
    ("fill_one_to_zero", r"'1\b", "'0"),
    ("xor_to_and", r" \^ ", " & "),
    ("shl_to_shr", r"<<(?!=)", ">>"),
]

SKIP_LINE = re.compile(
    r"^\s*(//|`|module\b|endmodule\b|import\b|input\b|output\b|inout\b|logic\b|wire\b|reg\b|"
    r"bit\b|int\b|typedef\b|localparam\b|parameter\b|genvar\b|function\b|endfunction\b|"
    r"task\b|endtask\b|package\b|endpackage\b|\)|\.|end\b|begin\b|else\s*$|default\s*:\s*$)")
ASSERTION = re.compile(r"assert|assume|cover\s+property|\$error|\$fatal|\$display|property\b")
# loop headers, generate conditions and the reset branch are structure, not logic
STRUCTURE = re.compile(r"^\s*for\s*\(|begin\s*:\s*g_|rst_ni|rst_n\b")
CONTROL = re.compile(
    r"\bif\b|\bcase\b|\?|valid|ready|state|_en\b|enable|last|full|empty|count|ptr|pop|push|"
    r"req|ack|busy|done|start|lock|ref|stall|fire|sel|flag|credit|free|grant|hold|wr_|rd_")


def operators_for(text):
    found = []
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            new = text[:match.start()] + replacement + text[match.end():]
            found.append((name, new))
    return found


def candidates(paths):
    for path in paths:
        in_assertions = False
        in_block_comment = False
        with open(path, encoding="utf-8") as handle:
            for number, raw in enumerate(handle, 1):
                text = raw.rstrip("\n")
                stripped = text.strip()
                if "/*" in stripped:
                    in_block_comment = "*/" not in stripped
                    continue
                if in_block_comment:
                    in_block_comment = "*/" not in stripped
                    continue
                if re.match(r"//\s*ASSERTIONS", stripped):
                    in_assertions = True
                if stripped.startswith("endmodule"):
                    in_assertions = False
                if (in_assertions or not stripped or SKIP_LINE.match(text) or ASSERTION.search(text)
                        or STRUCTURE.search(text)):
                    continue
                code = text.split("//", 1)[0]
                if not operators_for(code):
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                print(f"{path}:{number}:{kind}")


def read_table(path):
    with open(path, encoding="utf-8", newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines))


def write_rows(path, rows, new_table):
    with open(path, "a" if not new_table else "w", encoding="utf-8", newline="") as handle:
        if new_table:
            handle.write(TABLE_NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, lineterminator="\n")
        if new_table:
            writer.writeheader()
        for row in rows:
            writer.writerow(row)


def make_row(table, spec, operator_index, test, new_table):
    """spec is file:line:class, operator_index picks from the line's own operators."""
    path, number, kind = spec.rsplit(":", 2)
    with open(path, encoding="utf-8") as handle:
        text = handle.read().split("\n")[int(number) - 1]
    code, _, comment = text.partition("//")
    name, new_code = operators_for(code)[int(operator_index) % len(operators_for(code))]
    new = new_code + ("//" + comment if comment else "")
    rows = [] if new_table else read_table(table)
    # ids are never reused, so a row that left the table keeps its number
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    row = {"id": str(next_id), "file": path, "line": number, "class": kind,
           "operator": name, "old": text.strip(), "new": new.strip(), "test": test}
    write_rows(table, [row], new_table)


def apply(table, row_id, root):
    for row in read_table(table):
        if row["id"] != row_id:
            continue
        path = f"{root}/{row['file']}"
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().split("\n")
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            print(f"mutant {row_id}: line {row['file']}:{row['line']} no longer holds the old text")
            return 3
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"]
        with open(path, "w", encoding="utf-8") as handle:
            handle.write("\n".join(lines))
        return 0
    print(f"mutant {row_id}: no such row")
    return 2


def main():
    command = sys.argv[1] if len(sys.argv) > 1 else ""
    if command == "candidates":
        candidates(sys.argv[2:])
    elif command == "operators":
        print(len(operators_for(sys.stdin.read().split("//", 1)[0])))
    elif command == "add":
        make_row(sys.argv[2], sys.argv[3], sys.argv[4], sys.argv[5], sys.argv[6] == "new")
    elif command == "rows":
        for row in read_table(sys.argv[2]):
            print(row["id"], row["test"])
    elif command == "lines":
        for row in read_table(sys.argv[2]):
            print(f"{row['file']}:{row['line']}")
    elif command == "apply":
        return apply(sys.argv[2], sys.argv[3], sys.argv[4])
    else:
        print("usage: mutate.py candidates FILES | add TABLE SPEC OP TEST new|old | rows TABLE | "
              "lines TABLE | apply TABLE ID ROOT", file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())
