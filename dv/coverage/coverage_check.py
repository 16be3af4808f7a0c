#!/usr/bin/env python3
"""Merge Verilator coverage data files and check line, branch and cover-point figures."""
import argparse
import collections
import glob
import os
import sys

FIELD = "\001"
VALUE = "\002"


def parse_key(key):
    fields = {}
    for item in key.split(FIELD):
        name, _, value = item.partition(VALUE)
        if name:
            fields[name] = value
    return fields


def source_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_data(paths, root):
    """Sum every point over files and instances, keyed by file, line, column, type and kind."""
    points = {}
    for path in paths:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for number, line in enumerate(handle, 1):
                if not line.startswith("C '"):
                    continue
                key, _, count = line[3:].rstrip("\n").rpartition("' ")
                fields = parse_key(key)
                name = os.path.relpath(os.path.normpath(os.path.join(root, fields.get("f", ""))), root)
                kind = fields.get("t", "")
                if kind not in ("line", "branch"):
                    continue
                try:
                    first = int(fields.get("l", "0"))
                    hits = int(count)
                except ValueError:
                    raise SystemExit(f"coverage: {path}:{number}: unreadable point")
                ident = (name, first, fields.get("n", ""), kind, fields.get("o", ""))
                entry = points.setdefault(ident, {"hits": 0, "lines": set()})
                entry["hits"] += hits
                entry["lines"] |= source_lines(fields.get("S", ""), first)
    return points


def read_exclusions(path, root):
    """Each entry is 'file:line[:arm] | exact text of that line | reason'."""
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            parts = [part.strip() for part in line.rstrip("\n").split(" | ")]
            if len(parts) != 3 or not all(parts) or ":" not in parts[0]:
                raise SystemExit(f"coverage: {path}:{number}: expected 'file:line[:arm] | source text | reason'")
            place, text, reason = parts
            fields = place.split(":")
            name, line_text = fields[0], fields[1] if len(fields) > 1 else ""
            arm = fields[2] if len(fields) > 2 else ""
            try:
                with open(os.path.join(root, name), encoding="utf-8") as source:
                    body = source.read().splitlines()
                line_number = int(line_text)
            except (OSError, ValueError):
                raise SystemExit(f"coverage: {path}:{number}: cannot read {place}")
            if not 0 < line_number <= len(body) or body[line_number - 1].strip() != text:
                raise SystemExit(f"coverage: {path}:{number}: {place} no longer reads '{text}'")
            entries.append((name, line_number, arm, reason))
    return entries


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", action="append", required=True, help="folder of .dat files")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--cover-counts", required=True)
    parser.add_argument("--line-min", type=float, default=90.0)
    parser.add_argument("--branch-min", type=float, default=90.0)
    parser.add_argument("--prefix", default="rtl/")
    args = parser.parse_args()
    root = os.getcwd()
    faults = []

    # DATA FILES
    paths = []
    for folder in args.data:
        found = sorted(path for path in glob.glob(os.path.join(folder, "**", "*.dat"), recursive=True)
                       if "/obj/" not in path)
        if not found:
            faults.append(f"no coverage data in {folder}")
        paths += found
    points = read_data(paths, root)
    points = {ident: entry for ident, entry in points.items() if ident[0].startswith(args.prefix)}
    if not points:
        faults.append(f"no coverage points in {args.prefix}")

    # EXCLUSIONS
    excluded = {}
    for name, line, arm, reason in read_exclusions(args.exclude, root):
        matched = [ident for ident in points
                   if ident[0] == name and ident[1] == line and arm in ("", ident[4])]
        if not matched:
            faults.append(f"exclusion {name}:{line}{':' + arm if arm else ''} names no coverage point")
        for ident in matched:
            excluded[ident] = reason
    kept = {ident: entry for ident, entry in points.items() if ident not in excluded}

    # FIGURES PER FILE
    per_file = collections.defaultdict(lambda: {"lines": {}, "branch": [0, 0]})
    for (name, _, _, kind, _), entry in kept.items():
        record = per_file[name]
        for line in entry["lines"]:
            record["lines"][line] = record["lines"].get(line, False) or entry["hits"] > 0
        if kind == "branch":
            record["branch"][1] += 1
            record["branch"][0] += entry["hits"] > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    report = ["file                          lines hit/total       %   branches hit/total       %"]
    line_hit = line_total = branch_hit = branch_total = 0
    for name in sorted(per_file):
        record = per_file[name]
        hit, total = sum(record["lines"].values()), len(record["lines"])
        bhit, btotal = record["branch"]
        line_hit, line_total = line_hit + hit, line_total + total
        branch_hit, branch_total = branch_hit + bhit, branch_total + btotal
        report.append(f"{name:30s} {hit:6d}/{total:<6d} {percent(hit, total):6.1f}   "
                      f"{bhit:8d}/{btotal:<6d} {percent(bhit, btotal):6.1f}")
    line_pct, branch_pct = percent(line_hit, line_total), percent(branch_hit, branch_total)
    report.append(f"{'total':30s} {line_hit:6d}/{line_total:<6d} {line_pct:6.1f}   "
                  f"{branch_hit:8d}/{branch_total:<6d} {branch_pct:6.1f}")

    # UNCOVERED AND EXCLUDED POINTS
    missed = sorted(ident for ident, entry in kept.items() if entry["hits"] == 0)
    listing = [f"{name}:{line} {kind} {comment}" for name, line, _, kind, comment in missed]
    exclusions = [f"{ident[0]}:{ident[1]} {ident[3]} {ident[4]}  ({reason})"
                  for ident, reason in sorted(excluded.items())]

    # COVER POINTS
    try:
        with open(args.cover_points, encoding="utf-8") as handle:
            wanted = [line.strip() for line in handle if line.strip() and not line.startswith("#")]
        with open(args.cover_counts, encoding="utf-8") as handle:
            counts = {}
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    counts[words[0]] = counts.get(words[0], 0) + int(words[1])
    except OSError as error:
        raise SystemExit(f"coverage: FAIL, {error}")
    if not wanted:
        faults.append(f"{args.cover_points} lists no cover points")
    unhit = [point for point in wanted if not counts.get(point)]

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as handle:
        handle.write(f"data files: {len(paths)}\n\n")
        handle.write("\n".join(report) + "\n\n")
        handle.write(f"cover points: {len(wanted) - len(unhit)} of {len(wanted)} hit\n")
        handle.write("".join(f"  never hit: {point}\n" for point in unhit) + "\n")
        handle.write(f"excluded points: {len(exclusions)}\n")
        handle.write("".join(f"  {line}\n" for line in exclusions) + "\n")
        handle.write(f"uncovered points: {len(listing)}\n")
        handle.write("".join(f"  {line}\n" for line in listing))

    print("\n".join(report))
    print(f"cover points: {len(wanted) - len(unhit)} of {len(wanted)} hit")
    print(f"{len(exclusions)} points excluded, {len(listing)} uncovered, listed in {args.out}/report.txt")
    if line_pct < args.line_min:
        faults.append(f"line coverage {line_pct:.1f}% is below {args.line_min:.0f}%")
    if branch_pct < args.branch_min:
        faults.append(f"branch coverage {branch_pct:.1f}% is below {args.branch_min:.0f}%")
    if unhit:
        faults.append(f"cover points never hit: {' '.join(unhit)}")
    for fault in faults:
        print(f"coverage: FAIL, {fault}")
    if not faults:
        print("coverage: PASS")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
