#!/usr/bin/env python3
import argparse
import multiprocessing
import sys

import numpy as np

import hx_cli
import hx_float as fl
from ber import CASES, LLR_SCALE, PRIOR_MI, VECTORS_PER_CHANNEL

# counts of the driver's "stats" line, in its order
FIELDS = ("survivors", "saturated", "penalty", "ties", "vectors", "vectors_saturated", "positions",
          "one", "both", "largest")

PRIOR_KINDS = ("mi", "agree", "contrary")


def priors_of(kind, rng, bits):
    """A priori codes of the bits sent: consistent Gaussian of mutual information
    PRIOR_MI as in make ber, or magnitude 127 with or against the bit sent."""
    if kind == "mi":
        return fl.consistent_priors(rng, bits, PRIOR_MI, LLR_SCALE / 16)
    sign = 1 - 2 * bits
    return 127 * (sign if kind == "agree" else -sign)


def run_point(task):
    """Saturation counts of the model over channels of one SNR point, with
    the channels, symbols and noise of make ber for the same seed."""
    n, mod, snr_db, channels, k, seed, kind, scale = task
    rng = np.random.default_rng(seed)
    prior_rng = np.random.default_rng([seed, 1])
    mods = [mod] * n
    sigma2 = n * 10 ** (-snr_db / 10)
    jobs = []
    for _ in range(channels):
        h = fl.rayleigh(rng, n, n)
        idx = fl.random_symbols(rng, mods, VECTORS_PER_CHANNEL)
        y = fl.symbols_unit(mods, idx) @ h.T + fl.awgn(rng, (VECTORS_PER_CHANNEL, n), sigma2)
        la = priors_of(kind, prior_rng, fl.bits_of(mods, idx))
        for extrinsic in (False, True):
            jobs.append("stats " + hx_cli.job_text(h, y, sigma2, mods, k=k, scale=scale, la=la,
                                                    extrinsic=extrinsic))
    totals = np.zeros((2, len(FIELDS)), dtype=np.int64)
    job = 0
    for words in hx_cli.run(jobs):
        if words[0] != "stats":
            continue
        values = np.array([int(w) for w in words[1:]], dtype=np.int64)
        row = totals[job % 2]
        row[:-1] += values[:-1]
        row[-1] = max(row[-1], values[-1])
        job += 1
    if job != len(jobs):
        raise RuntimeError(f"model driver gave {job} stats lines for {len(jobs)} jobs")
    return totals


def percent(part, whole):
    return 100.0 * part / whole if whole else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--channels", type=int, default=125, help="channels per SNR point")
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--k", type=int, default=10)
    args = parser.parse_args()

    with multiprocessing.Pool(args.workers) as pool:
        for name, case in CASES.items():
            # the points of make ber, and below them down to -10 dB in steps of 2 dB
            low = np.arange(-10.0, case["snr"][0] - 1.0, 2.0)
            snrs = np.concatenate([low, case["snr"]])
            for kind in PRIOR_KINDS:
                tasks = []
                for p, snr in enumerate(snrs):
                    # at the points of make ber, the seed of its first chunk there
                    point = p - len(low) if p >= len(low) else 1000 + p
                    seed = args.seed * 1000003 + case["n"] * 10007 + point * 101
                    tasks.append((case["n"], case["mod"], snr, args.channels, args.k, seed, kind,
                                  LLR_SCALE))
                results = pool.map(run_point, tasks)
                print(f"{name}, K = {args.k}, priors {kind}, llr_scale {LLR_SCALE}, "
                      f"{args.channels * VECTORS_PER_CHANNEL} vectors a point, make ber from "
                      f"{case['snr'][0]:.1f} dB")
                print("  SNR dB   survivors saturated %   by penalty %   vectors with one %"
                      "   LLRs one minimum %   both minima %   largest app / ext")
                for snr, totals in zip(snrs, results):
                    app, ext = totals
                    print(f"  {snr:6.1f}   {percent(app[1], app[0]):21.4f}   "
                          f"{percent(app[2], app[0]):12.4f}   {percent(app[5], app[4]):17.4f}   "
                          f"{percent(app[7], app[6]):18.4f}   {percent(app[8], app[6]):13.4f}   "
                          f"{app[9]:7d} / {ext[9]:d}")
                ber_points = results[len(low):]
                saturated = sum(int(t[0][1]) for t in ber_points)
                survivors = sum(int(t[0][0]) for t in ber_points)
                vectors = sum(int(t[0][5]) for t in ber_points)
                both = sum(int(t[0][8]) for t in ber_points)
                positions = sum(int(t[0][6]) for t in ber_points)
                print(f"  points of make ber: {saturated} of {survivors} survivors saturated, "
                      f"{vectors} vectors with a saturated candidate, {both} of {positions} "
                      f"LLRs with both minima saturated")
    return 0


if __name__ == "__main__":
    sys.exit(main())
