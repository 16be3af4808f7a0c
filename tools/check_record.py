#!/usr/bin/env python3
"""Pass only when a synthesis run record says the run ended in a pass."""
import json
import sys


def main():
    if len(sys.argv) != 3:
        print("usage: check_record.py RECORD EXIT_STATUS", file=sys.stderr)
        return 2
    path, seen = sys.argv[1], int(sys.argv[2])
    try:
        with open(path, encoding="utf-8") as handle:
            record = json.load(handle)
    except (OSError, ValueError) as error:
        print(f"{path}: no readable run record ({error})")
        return 1

    end = record.get("end")
    code = record.get("exit_code")
    if record.get("schema") != "run-record/0" or end is None or code is None:
        print(f"{path}: not a run record this script understands")
        return 1
    if code != seen:
        print(f"{path}: record says exit code {code}, the run ended with {seen}")
        return 1

    failed = [c["name"] for c in record.get("checks", []) if c.get("state") not in ("pass", "off")]
    for reason in record.get("reasons", []):
        print(f"{path}: {reason.get('code', '')} {reason.get('detail', '')} {reason.get('place', '')}")
    if end != "pass" or code != 0 or failed:
        print(f"{path}: end {end}, exit code {code}, checks not passed: {', '.join(failed) or 'none'}")
        return 1
    print(f"{path}: pass ({record.get('claim', '')})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
