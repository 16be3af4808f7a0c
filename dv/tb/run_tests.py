#!/usr/bin/env python3
"""Run unit test targets and top-level testbench seeds, and report one verdict."""
import argparse
import concurrent.futures
import os
import shlex
import subprocess
import sys
import time

UNIT_TIMEOUT_S = 900
BUILD_TIMEOUT_S = 1800
TEST_TIMEOUT_S = 600


def read_known(path):
    known = {}
    if not path:
        return known
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 1)
            if len(parts) < 2:
                raise SystemExit(f"{path}:{number}: a known issue needs a reason: {line}")
            known[parts[0]] = parts[1]
    return known


def read_suite(path):
    runs = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 2:
                raise SystemExit(f"{path}:{number}: expected 'test seeds [+plusargs]'")
            test, seeds, extra = words[0], words[1], words[2:]
            for seed in expand_seeds(seeds):
                runs.append((test, seed, extra))
    return runs


def shard_of(runs, text):
    if not text:
        return runs
    index, _, count = text.partition("/")
    index, count = int(index), int(count)
    if not 1 <= index <= count:
        raise SystemExit(f"--shard {text}: expected K/N with 1 <= K <= N")
    return runs[index - 1::count]


def expand_seeds(text):
    seeds = []
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            seeds.extend(range(int(low), int(high) + 1))
        else:
            seeds.append(int(part))
    return seeds


def run_command(command, log_path, timeout, cwd=None):
    start = time.monotonic()
    with open(log_path, "w", encoding="utf-8") as log:
        try:
            result = subprocess.run(
                command,
                shell=isinstance(command, str),
                stdout=log,
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                timeout=timeout,
                cwd=cwd,
                check=False,
            )
            code = result.returncode
        except subprocess.TimeoutExpired:
            log.write(f"\nrunner: wall-clock time-out after {timeout} s\n")
            code = "timeout"
        except OSError as error:
            log.write(f"\nrunner: could not start: {error}\n")
            code = "no-start"
    return code, time.monotonic() - start


def unit_job(make, target, out):
    log = os.path.join(out, "units", f"{target}.log")
    code, seconds = run_command(f"{make} {shlex.quote(target)}", log, UNIT_TIMEOUT_S)
    return target, code, seconds, log


def build_job(command, number, out):
    name = "build" if number == 0 else f"build-{number + 1}"
    log = os.path.join(out, f"{name}.log")
    code, seconds = run_command(command, log, BUILD_TIMEOUT_S)
    return name, code, seconds, log


def submit_runs(pool, pending, results, args, runs, built):
    if runs and not os.path.isfile(args.bin):
        built = False
    if built:
        pending += [pool.submit(test_job, args.bin, test, seed, extra, args.out,
                                args.test_timeout)
                    for test, seed, extra in runs]
    else:
        for test, seed, _ in runs:
            results.append((f"{test}/{seed}", "no-build", 0.0, os.path.join(args.out, "build.log")))


def test_job(binary, test, seed, extra, out, timeout):
    name = f"{test}/{seed}"
    log = os.path.join(out, "top", f"{test}.{seed}.log")
    command = [binary, f"+test={test}", f"+seed={seed}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + extra
    code, seconds = run_command(command, log, timeout)
    return name, code, seconds, log


def measures_of(log):
    found = []
    try:
        with open(log, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                if line.startswith("MEASURE "):
                    found.append(line[len("MEASURE "):].rstrip())
    except OSError:
        pass
    return found


def cover_of(log):
    counts = {}
    try:
        with open(log, encoding="utf-8", errors="replace") as handle:
            for line in handle:
                if line.startswith("cover:"):
                    for item in line.split()[1:]:
                        name, _, value = item.partition("=")
                        counts[name] = counts.get(name, 0) + int(value or 0)
    except OSError:
        pass
    return counts


def read_points(path):
    if not path:
        return []
    with open(path, encoding="utf-8") as handle:
        return [line.strip() for line in handle if line.strip() and not line.startswith("#")]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--known", default="")
    parser.add_argument("--out", required=True)
    parser.add_argument("--units", default="")
    parser.add_argument("--make", default="make")
    parser.add_argument("--build", action="append", default=[])
    parser.add_argument("--after-build", default="")
    parser.add_argument("--bin", default="")
    parser.add_argument("--suite", default="")
    parser.add_argument("--cover", default="")
    parser.add_argument("--shard", default="")
    parser.add_argument("--test-timeout", type=int, default=TEST_TIMEOUT_S)
    args = parser.parse_args()

    known = read_known(args.known)
    runs = shard_of(read_suite(args.suite), args.shard) if args.suite else []
    os.makedirs(os.path.join(args.out, "units"), exist_ok=True)
    os.makedirs(os.path.join(args.out, "top"), exist_ok=True)
    results = []

    builders = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(args.build)))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool, builders:
        # unit targets and the builds side by side
        pending = [pool.submit(unit_job, args.make, target, args.out)
                   for target in args.units.split()]
        builds = [builders.submit(build_job, command, number, args.out)
                  for number, command in enumerate(args.build)]
        failed_build = None
        for number, future in enumerate(builds):
            name, code, seconds, log = future.result()
            if code != 0:
                failed_build = failed_build or log
                results.append((name, code, seconds, log))
            # the suite runs on the first build as soon as it is ready
            if number == 0:
                submit_runs(pool, pending, results, args, runs, code == 0)
        if not builds:
            submit_runs(pool, pending, results, args, runs, True)

        # units that run on the other builds wait for all of them
        for target in args.after_build.split():
            if failed_build:
                results.append((target, "no-build", 0.0, failed_build))
            else:
                pending.append(pool.submit(unit_job, args.make, target, args.out))

        for future in concurrent.futures.as_completed(pending):
            results.append(future.result())

    passed, failed, known_failed, measures = [], [], [], []
    cover = {}
    for name, code, seconds, log in sorted(results, key=lambda item: item[0]):
        base = name.split("/")[0]
        reason = known.get(name) or known.get(base)
        measures += [f"{name}: {m}" for m in measures_of(log)]
        for point, count in cover_of(log).items():
            cover[point] = cover.get(point, 0) + count
        if code == 0:
            passed.append(name)
            note = "  (listed as a known issue, now passes)" if reason else ""
            print(f"PASS   {name:40s} {seconds:7.1f} s{note}")
        elif reason:
            known_failed.append(name)
            print(f"KNOWN  {name:40s} {seconds:7.1f} s  {reason}")
        else:
            failed.append(name)
            print(f"FAIL   {name:40s} {seconds:7.1f} s  exit {code}, log {log}")

    if measures:
        print("\nmeasurements:")
        for line in measures:
            print(f"  {line}")
        with open(os.path.join(args.out, "measures.txt"), "w", encoding="utf-8") as handle:
            handle.write("\n".join(measures) + "\n")

    if cover:
        with open(os.path.join(args.out, "cover.txt"), "w", encoding="utf-8") as handle:
            for point in sorted(cover):
                handle.write(f"{point} {cover[point]}\n")
        missed = [point for point in read_points(args.cover) if not cover.get(point)]
        print(f"\ncover points: {len(read_points(args.cover)) - len(missed)} of "
              f"{len(read_points(args.cover))} hit (counts in {args.out}/cover.txt)")
        if missed:
            print(f"cover points never hit: {' '.join(missed)}")

    if known_failed:
        print(f"\n{len(known_failed)} known issues failed as listed in {args.known}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
