#!/usr/bin/env python3
"""Print the worst estimate slack of each module and the paths below zero of a synthesis estimate."""
import re
import sys

HEADER = re.compile(r"^Module (\S+):")
PATH = re.compile(r"^Path from (\S+) to (\S+): .*slack (-?[0-9.]+)")


def main():
    if len(sys.argv) != 2:
        print("usage: estimate_slack.py ESTIMATE", file=sys.stderr)
        return 2
    module = None
    worst = {}
    negative = []
    with open(sys.argv[1], encoding="utf-8") as handle:
        for line in handle:
            header = HEADER.match(line)
            if header:
                module = header.group(1)
                continue
            path = PATH.match(line)
            if path:
                if module is None:
                    print(f"{sys.argv[1]}: a path before any module header")
                    return 1
                start, end, slack = path.group(1), path.group(2), float(path.group(3))
                worst[module] = min(worst.get(module, slack), slack)
                if slack < 0:
                    negative.append((slack, module, start, end))
    if not worst:
        print(f"{sys.argv[1]}: no paths found")
        return 1
    print("estimate: worst slack by module (ps)")
    for name, slack in sorted(worst.items(), key=lambda item: item[1]):
        print(f"  {slack:10.3f}  {name}")
    print(f"estimate: {len(negative)} listed paths below zero")
    for slack, name, start, end in sorted(negative):
        print(f"  {slack:10.3f}  {name}: {start} -> {end}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
