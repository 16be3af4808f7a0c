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
LLR_SCALE = 0x20  # reset value, 2.0 codes a nat
PRIOR_MI = 0.5  # mutual information of the a priori LLRs

CASES = {
    "8x8 16-QAM": dict(n=8, mod=1, snr=np.arange(10.0, 22.1, 1.0)),
    "4x4 256-QAM": dict(n=4, mod=3, snr=np.arange(22.0, 38.1, 1.0)),
}


def model_bits(results, mods):
    decisions = [np.array([index for index, _ in job["vectors"]]) for job in results]
    return np.concatenate([fl.bits_of(mods, d) for d in decisions])


def run_point(task):
    """Bit errors at one SNR, on the same channels, symbols and noise, of the
    fixed-point model and the double-precision K-best, and, with a priori
    LLRs of the given mutual information, of the model and of the
    double-precision prior-mode search. The priors have a generator of their
    own, so the first two counts do not depend on them."""
    n, mod, snr_db, channels, k, seed, prior_mi = task
    rng = np.random.default_rng(seed)
    prior_rng = np.random.default_rng([seed, 1])
    mods = [mod] * n
    sigma2 = n * 10 ** (-snr_db / 10)
    jobs, prior_jobs, sent, ref, hs, ys, las = [], [], [], [], [], [], []
    for _ in range(channels):
        h = fl.rayleigh(rng, n, n)
        idx = fl.random_symbols(rng, mods, VECTORS_PER_CHANNEL)
        y = fl.symbols_unit(mods, idx) @ h.T + fl.awgn(rng, (VECTORS_PER_CHANNEL, n), sigma2)
        jobs.append(hx_cli.job_text(h, y, sigma2, mods, k=k))
        sent.append(fl.bits_of(mods, idx))
        ref.append(fl.bits_of(mods, fl.float_kbest_detect(h, y, sigma2, mods, k)))
        if prior_mi is not None:
            la = fl.consistent_priors(prior_rng, sent[-1], prior_mi, LLR_SCALE / 16)
            prior_jobs.append(hx_cli.job_text(h, y, sigma2, mods, k=k, scale=LLR_SCALE, la=la))
            hs.append(h)
            ys.append(y)
            las.append(la)
    tx = np.concatenate(sent)
    fixed_errors = int(np.sum(model_bits(hx_cli.parse(hx_cli.run(jobs), n, n), mods) != tx))
    float_errors = int(np.sum(np.concatenate(ref) != tx))
    prior_errors = float_prior_errors = 0
    if prior_mi is not None:
        prior_errors = int(np.sum(model_bits(hx_cli.parse(hx_cli.run(prior_jobs), n, n), mods) != tx))
        decisions = fl.float_prior_detect(hs, ys, sigma2, mods, k, las, LLR_SCALE / 16)
        float_prior_errors = int(np.sum(fl.bits_of(mods, decisions) != tx))
    return fixed_errors, float_errors, tx.size, prior_errors, float_prior_errors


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
    parser.add_argument("--no-prior", action="store_true", help="leave out the figures with a priori LLRs")
    args = parser.parse_args()
    prior_mi = None if args.no_prior else PRIOR_MI

    failed = False
    prior_counts = {}
    with multiprocessing.Pool(args.workers) as pool:
        for name, case in CASES.items():
            tasks = []
            for p, snr in enumerate(case["snr"]):
                for w in range(args.chunks):
                    seed = args.seed * 1000003 + case["n"] * 10007 + p * 101 + w
                    tasks.append((case["n"], case["mod"], snr, args.channels, args.k, seed, prior_mi))
            counts = np.array(pool.map(run_point, tasks)).reshape(len(case["snr"]), args.chunks, 5).sum(axis=1)
            prior_counts[name] = counts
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

    if prior_mi is not None:
        for name, case in CASES.items():
            failed |= not report_prior(name, case["snr"], prior_counts[name], args.k, prior_mi)
    return 1 if failed else 0


def report_prior(name, snr, counts, k, prior_mi):
    """Iterative gain: the model with priors against the model without them
    and against the double-precision prior-mode search."""
    plain = counts[:, 0] / counts[:, 2]
    prior = counts[:, 3] / counts[:, 2]
    double = counts[:, 4] / counts[:, 2]
    print(f"{name}, K = {k}, a priori LLRs of mutual information {prior_mi:g}, {counts[0, 2]} bits a point")
    print("  SNR dB   fixed point, no priors   fixed point, priors   double precision, priors")
    for point, a, b, c in zip(snr, plain, prior, double):
        print(f"  {point:6.1f}   {a:22.3e}   {b:19.3e}   {c:23.3e}")
    at_plain = snr_at(snr, plain, TARGET_BER)
    at_prior = snr_at(snr, prior, TARGET_BER)
    at_double = snr_at(snr, double, TARGET_BER)
    if at_plain is None or at_prior is None or at_double is None:
        print(f"FAIL {name} with priors: a curve does not cross BER {TARGET_BER:g} in the SNR range")
        return False
    gain = at_plain - at_prior
    gap = at_prior - at_double
    ok_gain = gain > 0
    ok_gap = gap <= MAX_GAP_DB
    print(f"{'PASS' if ok_gain else 'FAIL'} {name} with priors: BER {TARGET_BER:g} at {at_prior:.2f} dB, "
          f"{gain:.2f} dB below {at_plain:.2f} dB without priors")
    print(f"{'PASS' if ok_gap else 'FAIL'} {name} with priors: BER {TARGET_BER:g} at {at_prior:.2f} dB fixed "
          f"point, {at_double:.2f} dB double precision, gap {gap:.2f} dB (limit {MAX_GAP_DB} dB)")
    return ok_gain and ok_gap


if __name__ == "__main__":
    sys.exit(main())
