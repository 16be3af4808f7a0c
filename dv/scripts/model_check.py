#!/usr/bin/env python3
import argparse
import sys

import numpy as np

import hx_cli
import hx_float as fl

failures = []

# ML metric resolution of the model, in units of sigma^2 (see doc/model.rst)
ML_TOLERANCE = 0.25


def check(ok, what):
    print(("PASS " if ok else "FAIL ") + what)
    if not ok:
        failures.append(what)


def quantized(h, y):
    hr, hi = hx_cli.quantize(h)
    yr, yi = hx_cli.quantize(y)
    return (hr + 1j * hi) / 2048.0, (yr + 1j * yi) / 2048.0


def draw_2x2(rng, mod, channels, vectors, sigma2):
    """Rayleigh 2x2 channels with vectors of random symbols and noise."""
    mods = [mod] * 2
    drawn = []
    for _ in range(channels):
        h = fl.rayleigh(rng, 2, 2)
        idx = fl.random_symbols(rng, mods, vectors)
        y = fl.symbols_unit(mods, idx) @ h.T + fl.awgn(rng, (vectors, 2), sigma2)
        drawn.append((h, y))
    return drawn


def ml_sigma2(snr_db):
    return 2 * 10 ** (-snr_db / 10)


# The reference check and the two ML comparisons draw from one generator, in
# this order, so that their inputs depend on the seed alone.
ML_CASES = {"qpsk": (0, 6), "16qam": (1, 14)}


def draw_ml_inputs(seed, channels=50, vectors=64):
    rng = np.random.default_rng(seed)
    drawn = {"reference": draw_2x2(rng, 1, 20, 64, 0.05)}
    for name, (mod, snr_db) in ML_CASES.items():
        drawn[name] = draw_2x2(rng, mod, channels, vectors, ml_sigma2(snr_db))
    return drawn


def ml_equality(drawn, mod, snr_db, k, wide):
    """Model decisions at K = k against exhaustive ML on 2x2. With wide set,
    the tree keeps k survivors at every level through the model-only search
    width, otherwise the job goes through the block's K decision with fixed
    K = k. A decision that differs counts as equal only when its ML metric is
    within ML_TOLERANCE of the minimum, the resolution of the model's
    fixed-point metric. For a decision beyond it, the message also tells
    whether the double-precision K-best with the same K made the same
    decision, which marks a miss of the K-best search rather than of the
    fixed-point arithmetic."""
    n = m = 2
    mods = [mod] * n
    sigma2 = ml_sigma2(snr_db)
    jobs, inputs = [], []
    for h, y in drawn:
        hq, yq = quantized(h, y)
        if wide:
            jobs.append(hx_cli.job_text(hq, yq, sigma2, mods, search_k=k))
        else:
            jobs.append(hx_cli.job_text(hq, yq, sigma2, mods, k=k))
        kbest = fl.float_kbest_detect(hq, yq, hx_cli.sigma2_code(sigma2) / 2**18, mods, k)
        inputs.append((hq, yq, fl.exhaustive_ml(hq, yq, mods), kbest))
    results = hx_cli.parse(hx_cli.run(jobs), n, m)
    exact = beyond = beyond_kbest = total = 0
    worst = 0.0
    for job, (hq, yq, ml, kbest) in zip(results, inputs):
        for v, ((index, _), want) in enumerate(zip(job["vectors"], ml)):
            total += 1
            if np.array_equal(index, want):
                continue
            exact += 1
            got = fl.symbols_unit(mods, index[None])[0]
            best = fl.symbols_unit(mods, want[None])[0]
            gap = (np.sum(np.abs(yq[v] - hq @ got) ** 2) - np.sum(np.abs(yq[v] - hq @ best) ** 2))
            worst = max(worst, gap / sigma2)
            if gap > ML_TOLERANCE * sigma2:
                beyond += 1
                beyond_kbest += int(np.array_equal(index, kbest[v]))
    expected = sum(y.shape[0] for _, y in drawn)
    name = {0: "QPSK", 1: "16-QAM"}[mod]
    search = f"full K ({k} survivors)" if wide else f"fixed K = {k}"
    check(total == expected and beyond == 0,
          f"2x2 {name} decisions at {search} equal exhaustive ML at {snr_db} dB: {exact} of {total} "
          f"differ, {beyond} by more than {ML_TOLERANCE} sigma^2 (worst {worst:.3f} sigma^2, "
          f"{beyond_kbest} of them also the double-precision K-best's decision)")


def reference_self_check(drawn):
    """The double-precision K-best at full K, with the bias correction, must
    equal exhaustive ML, so that the BER reference is the intended detector."""
    mods = [1, 1]
    differ = total = 0
    for h, y in drawn:
        full = fl.float_kbest_detect(h, y, 0.05, mods, 256)
        differ += int(np.sum(np.any(full != fl.exhaustive_ml(h, y, mods), axis=(1, 2))))
        total += y.shape[0]
    check(differ == 0, f"double-precision K-best at full K equals exhaustive ML on 2x2 16-QAM "
          f"({differ} of {total} differ)")


def qr_accuracy(rng, channels):
    """Model R and Q1^H against double-precision sorted MMSE QR of the same
    quantized inputs, on Rayleigh and Kronecker-correlated channels whose
    pivot choices are not near ties."""
    worst_r = worst_q = worst_hq = 0.0
    order_wrong = compared = 0
    for n in range(1, 9):
        for trial in range(channels):
            m = int(rng.integers(n, 9))
            sigma2 = 10 ** rng.uniform(-2.5, 0)
            if trial % 2:
                h = fl.kronecker(rng, m, n, rho_rx=0.7, rho_tx=0.5)
            else:
                h = fl.rayleigh(rng, m, n)
            hq, _ = quantized(h, np.zeros((1, m)))
            sq = hx_cli.sigma2_code(sigma2) / 2**18
            perm, r, q1 = fl.sorted_mmse_qr(hq, sq)
            job = hx_cli.parse(hx_cli.run([hx_cli.job_text(hq, None, sigma2, [1] * n)]), n, m)[0]
            if not near_tie(hq, sq):
                compared += 1
                if not np.array_equal(job["perm"], perm):
                    order_wrong += 1
                    continue
                worst_r = max(worst_r, np.max(np.abs(job["r"] - np.triu(r))))
                worst_q = max(worst_q, np.max(np.abs(job["qh"] - q1.conj().T)))
                product = job["qh"].conj().T @ job["r"]
                worst_hq = max(worst_hq, np.max(np.abs(hq[:, job["perm"]] - product)))
    check(order_wrong == 0, f"QR order equals floating point on {compared} channels "
          f"({order_wrong} differ)")
    # qr.rst states 2^-9 for R, 2^-10 for Q1^H and 2^-8 for HP - Q1 R; Q1^H is held to 2^-11
    check(worst_r <= 2.0**-9, f"QR R within 2^-9 of floating point (worst {worst_r:.2e})")
    check(worst_q <= 2.0**-11, f"QR Q1^H within 2^-11 of floating point (worst {worst_q:.2e})")
    check(worst_hq <= 2.0**-8, f"QR HP - Q1 R within 2^-8 (worst {worst_hq:.2e})")


def near_tie(h, sigma2, margin=0.02):
    """True when two candidate pivots of the sorted MMSE order differ by less
    than margin relative to each other at some step."""
    m, n = h.shape
    a = h.conj().T @ h + sigma2 * np.eye(n)
    rem = list(range(n))
    while len(rem) > 1:
        d = np.array([a[j, j].real for j in rem])
        order = np.argsort(d)
        if d[order[1]] - d[order[0]] < margin * abs(d[order[0]]):
            return True
        p = rem[order[0]]
        row = a[p, :] / np.sqrt(a[p, p].real)
        a = a - np.outer(row.conj(), row)
        rem.remove(p)
    return False


def kappa_ratio(rng, channels, rho=None):
    """Fraction of random 8x8 channels (Rayleigh, or Kronecker-correlated with
    exponential rho) whose model kappa is within a factor of two of the SVD
    value."""
    jobs, exact = [], []
    for _ in range(channels):
        h = fl.rayleigh(rng, 8, 8) if rho is None else fl.kronecker(rng, 8, 8, rho, rho)
        hq, _ = quantized(h, np.zeros((1, 8)))
        jobs.append(hx_cli.job_text(hq, None, 0.1, [1] * 8, command="cond"))
        exact.append(fl.condition_number(hq))
    results = hx_cli.parse(hx_cli.run(jobs), 8, 8)
    est = np.array([r["kappa"] for r in results])
    exact = np.array(exact)
    within = np.mean((est <= 2 * exact) & (est >= exact / 2))
    return within, est, exact


def check_ml_full_k(drawn):
    # 2x2 QPSK has 16 leaves and 2x2 16-QAM 256
    ml_equality(drawn["qpsk"], 0, ML_CASES["qpsk"][1], k=16, wide=True)
    ml_equality(drawn["16qam"], 1, ML_CASES["16qam"][1], k=256, wide=True)


def check_ml_k16(drawn):
    # the same inputs through the block's K decision at its cap
    ml_equality(drawn["qpsk"], 0, ML_CASES["qpsk"][1], k=16, wide=False)
    ml_equality(drawn["16qam"], 1, ML_CASES["16qam"][1], k=16, wide=False)


def check_qr(seed):
    qr_accuracy(np.random.default_rng([seed, 1]), channels=20)


def check_kappa(seed):
    within, _, _ = kappa_ratio(np.random.default_rng([seed, 2]), 1000)
    check(within >= 0.95, f"kappa within a factor of two of SVD on {100 * within:.1f}% "
          "of 1,000 8x8 channels")


CHECKS = ["reference", "ml-full-k", "ml-k16", "qr", "kappa"]
DEFAULT_CHECKS = ["reference", "ml-full-k", "qr", "kappa"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--only", nargs="+", choices=CHECKS, default=DEFAULT_CHECKS,
                        help="checks to run, by default all but ml-k16")
    args = parser.parse_args()

    drawn = draw_ml_inputs(args.seed)
    for name in CHECKS:
        if name not in args.only:
            continue
        if name == "reference":
            reference_self_check(drawn["reference"])
        elif name == "ml-full-k":
            check_ml_full_k(drawn)
        elif name == "ml-k16":
            check_ml_k16(drawn)
        elif name == "qr":
            check_qr(args.seed)
        else:
            check_kappa(args.seed)

    print(f"{'FAIL' if failures else 'PASS'}: model against floating point, "
          f"{' '.join(n for n in CHECKS if n in args.only)} ({len(failures)} failing)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
