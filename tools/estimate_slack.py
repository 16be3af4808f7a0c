#!/usr/bin/env python3
"""Pass a synthesis estimate only when every listed path meets the clock."""
import re
import sys

NUMBER = r"(-?[0-9]+(?:\.[0-9]+)?)"
HEADER = re.compile(r"^Module (\S+):")
PATH = re.compile(
    rf"^Path from (.+) to (.+): starts at {NUMBER}, arrives at {NUMBER}, "
    rf"is needed at {NUMBER}, slack {NUMBER}$"
)


def main():
    if len(sys.argv) != 2:
        print("usage: estimate_slack.py ESTIMATE", file=sys.stderr)
        return 2
    name = sys.argv[1]
    module = None
    worst = {}
    modules = []
    negative = []
    unread = []
    try:
        with open(name, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        print(f"{name}: no readable estimate ({error})")
        return 1

    # A line that starts a path or gives a slack has to be read in full, because a path
    # passed over could be the one that misses.
    for number, line in enumerate(lines, 1):
        header = HEADER.match(line)
        if header:
            module = header.group(1)
            modules.append(module)
            continue
        if not (line.startswith("Path") or re.search(r"\bslack\b", line)):
            continue
        path = PATH.match(line)
        if path is None:
            unread.append((number, "not a path line this script reads", line))
            continue
        if module is None:
            unread.append((number, "a path before any module header", line))
            continue
        start, end, slack = path.group(1), path.group(2), float(path.group(6))
        worst[module] = min(worst.get(module, slack), slack)
        if slack < 0:
            negative.append((slack, module, start, end))

    if worst:
        print("estimate: worst slack by module (ps)")
        for module, slack in sorted(worst.items(), key=lambda item: item[1]):
            print(f"  {slack:10.3f}  {module}")
    quiet = [module for module in modules if module not in worst]
    if quiet:
        print(f"estimate: modules without a timed path: {', '.join(quiet)}")
    print(f"estimate: {len(negative)} listed paths below zero")
    for slack, module, start, end in sorted(negative):
        print(f"  {slack:10.3f}  {module}: {start} -> {end}")

    failed = False
    for number, reason, line in unread:
        print(f"{name}:{number}: {reason}: {line}")
        failed = True
    if not worst:
        print(f"{name}: no paths found")
        failed = True
    if negative:
        print(f"estimate: {len(negative)} listed paths miss the clock")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
