#!/usr/bin/env python3
import argparse
import multiprocessing
import sys

import numpy as np

import hx_cli
import hx_float as fl

TARGET_BER = 1e-2
MAX_GAP_DB = 0.5
VECTORS_PER_CHANNEL = 16

CASES = {
    "8x8 16-QAM": dict(n=8, mod=1, snr=np.arange(10.0, 22.1, 1.0)),
    "4x4 256-QAM": dict(n=4, mod=3, snr=np.arange(22.0, 38.1, 1.0)),
}


def run_point(task):
    """Bit errors of the fixed-point model and of the double-precision K-best
    at one SNR, on the same channels, symbols and noise."""
    n, mod, snr_db, channels, k, seed = task
    rng = np.random.default_rng(seed)
    mods = [mod] * n
    sigma2 = n * 10 ** (-snr_db / 10)
    jobs, sent, ref = [], [], []
    for _ in range(channels):
        h = fl.rayleigh(rng, n, n)
        idx = fl.random_symbols(rng, mods, VECTORS_PER_CHANNEL)
        y = fl.symbols_unit(mods, idx) @ h.T + fl.awgn(rng, (VECTORS_PER_CHANNEL, n), sigma2)
        jobs.append(hx_cli.job_text(h, y, sigma2, mods, k=k))
        sent.append(fl.bits_of(mods, idx))
        ref.append(fl.bits_of(mods, fl.float_kbest_detect(h, y, sigma2, mods, k)))
    results = hx_cli.parse(hx_cli.run(jobs), n, n)
    fixed_errors = float_errors = bits = 0
    for job, tx, fb in zip(results, sent, ref):
        got = fl.bits_of(mods, np.array([index for index, _ in job["vectors"]]))
        fixed_errors += int(np.sum(got != tx))
        float_errors += int(np.sum(fb != tx))
        bits += tx.size
    return fixed_errors, float_errors, bits


def snr_at(snr, ber, target):
    """SNR where the BER curve crosses target, interpolated in log BER."""
    logs = np.log10(np.maximum(ber, 1e-12))
    for i in range(len(snr) - 1):
        if ber[i] >= target > ber[i + 1]:
            t = (np.log10(target) - logs[i]) / (logs[i + 1] - logs[i])
            return snr[i] + t * (snr[i + 1] - snr[i])
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--channels", type=int, default=125, help="channels per SNR point and chunk")
    parser.add_argument("--chunks", type=int, default=8, help="chunks per SNR point, each on its own seed")
    parser.add_argument("--workers", type=int, default=8)
    parser.add_argument("--k", type=int, default=10)
    args = parser.parse_args()

    failed = False
    with multiprocessing.Pool(args.workers) as pool:
        for name, case in CASES.items():
            tasks = []
            for p, snr in enumerate(case["snr"]):
                for w in range(args.chunks):
                    seed = args.seed * 1000003 + case["n"] * 10007 + p * 101 + w
                    tasks.append((case["n"], case["mod"], snr, args.channels, args.k, seed))
            counts = np.array(pool.map(run_point, tasks)).reshape(len(case["snr"]), args.chunks, 3).sum(axis=1)
            fixed = counts[:, 0] / counts[:, 2]
            double = counts[:, 1] / counts[:, 2]
            print(f"{name}, K = {args.k}, {counts[0, 2]} bits a point")
            print("  SNR dB   fixed-point BER   double-precision BER")
            for snr, a, b in zip(case["snr"], fixed, double):
                print(f"  {snr:6.1f}   {a:15.3e}   {b:20.3e}")
            at_fixed = snr_at(case["snr"], fixed, TARGET_BER)
            at_double = snr_at(case["snr"], double, TARGET_BER)
            if at_fixed is None or at_double is None:
                print(f"FAIL {name}: a curve does not cross BER {TARGET_BER:g} in the SNR range")
                failed = True
                continue
            gap = at_fixed - at_double
            ok = gap <= MAX_GAP_DB
            failed |= not ok
            print(f"{'PASS' if ok else 'FAIL'} {name}: BER {TARGET_BER:g} at {at_fixed:.2f} dB fixed "
                  f"point, {at_double:.2f} dB double precision, gap {gap:.2f} dB (limit {MAX_GAP_DB} dB)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
