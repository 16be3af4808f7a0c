#!/usr/bin/env python3
import argparse
import itertools
import sys

import numpy as np

import hx_cli
import hx_float as fl

# Every candidate is kept: 2x2 QPSK and 1x2 16-QAM both have 16 leaves
SHAPES = {"2x2 QPSK": (2, 2, 0), "1x2 16-QAM": (1, 2, 1)}
SEARCH_K = 16
SNR_DB = tuple(range(0, 21, 2))
INV_ENERGY = {0: 1 / 2, 1: 1 / 10, 2: 1 / 42, 3: 1 / 170, 4: 1 / 682}
SCALE = 0x20
PED_MAX = 2**24 - 1
METRIC_MAX = 2**20 - 1
CLIP = 64

failures = []


def check(ok, what):
    print(("PASS " if ok else "FAIL ") + what)
    if not ok:
        failures.append(what)


def draw_priors(rng, kind, shape):
    """Random codes over the whole input range, or strong ones with
    magnitude 112 to 128 and a random sign (-128 is read as -127)."""
    if kind == "random":
        return rng.integers(-128, 128, size=shape)
    magnitude = rng.integers(112, 129, size=shape)
    sign = rng.integers(0, 2, size=shape)
    return np.where(sign == 1, -magnitude, np.minimum(magnitude, 127))


def candidates(mods_det):
    """Every PAM index combination over the real levels, (C x 2n)."""
    axes = []
    for mod in mods_det:
        axes += [range(2 << mod)] * 2
    return np.array(list(itertools.product(*axes)), dtype=int)


def exhaustive(job, v, la, n, mods):
    """Double-precision max-log L_APP and extrinsic LLRs of vector v over all
    candidates, from the model's own y_hat, real R and f, so that the QR, the
    rotation and the 1/sigma^2 code are common to both sides. Metrics are in
    1/16 LLR code: PED / sigma^2 scaled by f, less the MMSE bias, plus 16
    |L_A| for every bit whose label disagrees with the sign of L_A. Returns
    the two LLR vectors (unsaturated), every candidate's metric, the PAM
    indices and the largest exact PED with its penalties, in PED units."""
    levels = 2 * n
    perm = job["perm"]
    mods_det = [mods[o] for o in perm]
    cand = candidates(mods_det)
    pam = np.array([2 << mods_det[j // 2] for j in range(levels)])
    symbols = 2 * cand - (pam[None, :] - 1)
    rr = job["rr"].astype(float)
    rr[np.arange(levels), np.arange(levels)] = np.maximum(np.diag(rr), 0)
    error = job["yhat"][v][None, :] - symbols @ np.triu(rr).T
    ped = np.sum(error.astype(float) ** 2, axis=1) / 2.0**8  # PED units, 2^-14
    bias = np.zeros(len(cand))
    offsets = fl.output_offsets(mods)
    labels = np.zeros((len(cand), len(la)), dtype=int)
    for j in range(levels):
        c, axis = divmod(j, 2)
        mod = mods_det[c]
        bias += symbols[:, j] ** 2 * INV_ENERGY[mod] * SCALE
        nb = fl.MOD_BITS[mod]
        table = fl.level_labels(mod)
        start = offsets[perm[c]] + axis * nb
        labels[:, start:start + nb] = table[cand[:, j]]
    prior = np.where(la < 0, 1, 0)
    penalty = 16.0 * np.sum((labels != prior[None, :]) * np.abs(la)[None, :], axis=1)
    metric = ped * job["f"] / 2.0**24 - bias + penalty
    if job["f"] > 0:
        ped = ped + penalty / 16 * 2.0**28 / job["f"]
    post = np.zeros(len(la))
    for k in range(len(la)):
        post[k] = (np.min(metric[labels[:, k] == 1]) - np.min(metric[labels[:, k] == 0])) / 16
    return post, post - la, metric, cand, np.max(ped)


def error_bound(f, levels, la, mods_det):
    """Largest difference the arithmetic allows between a model LLR and the
    double-precision value, in LLR codes (LLR generator specification,
    Accuracy with priors)."""
    unit = f / 2.0**24  # one PED unit in 1/16 code
    bias = 2 * sum(2 * 0.5 * ((2 << mod) - 1) ** 2 for mod in mods_det) * SCALE / 2.0**24
    spread = unit * (levels + len(la)) + 2.0**-9 * np.sum(np.abs(la)) + 1 + bias
    return 0.5 + spread / 16


def run_shape(rng, name, extrinsic_jobs, channels, vectors):
    """Every SNR point and prior kind of one shape, the odd channels' jobs
    with the extrinsic option."""
    n, m, mod = SHAPES[name]
    mods = [mod] * n
    size = hx_cli.llr_count(mods)
    jobs, inputs = [], []
    for snr_db in SNR_DB:
        sigma2 = n * 10 ** (-snr_db / 10)
        for kind in ("random", "strong"):
            for c in range(channels):
                h = fl.rayleigh(rng, m, n)
                idx = fl.random_symbols(rng, mods, vectors)
                y = fl.symbols_unit(mods, idx) @ h.T + fl.awgn(rng, (vectors, m), sigma2)
                la = draw_priors(rng, kind, (vectors, size))
                extrinsic = extrinsic_jobs and c % 2 == 1
                jobs.append(hx_cli.job_text(h, y, sigma2, mods, search_k=SEARCH_K, scale=SCALE, clip=CLIP,
                                            la=la, extrinsic=extrinsic))
                inputs.append((snr_db, kind, np.where(la == -128, -127, la), extrinsic))
    results = hx_cli.parse(hx_cli.run(jobs), n, m)

    worst = {}
    over = option_wrong = decision_wrong = total = near_saturation = 0
    fill = 0.0
    slack = np.inf
    for job, (snr_db, kind, la, extrinsic) in zip(results, inputs):
        mods_det = [mods[o] for o in job["perm"]]
        for v, (index, llr) in enumerate(job["vectors"]):
            total += 1
            post, ext, metric, cand, largest = exhaustive(job, v, la[v], n, mods)
            # the bound leaves out PED and metric saturation, so neither may be near
            near = max(largest / PED_MAX, np.max(metric) / METRIC_MAX)
            near_saturation += int(near > 15 / 16)
            fill = max(fill, near)
            bound = error_bound(job["f"], 2 * n, la[v], mods_det)
            d_post = np.max(np.abs(job["post"][v] - np.clip(post, -127, 127)))
            d_ext = np.max(np.abs(job["ext"][v] - np.clip(ext, -127, 127)))
            key = (snr_db, kind)
            worst[key] = max(worst.get(key, (0, 0, 0)), (max(d_post, d_ext), d_post, d_ext))
            over += int(max(d_post, d_ext) > bound)
            slack = min(slack, bound - max(d_post, d_ext))
            option_wrong += int(not np.array_equal(llr, job["ext"][v] if extrinsic else job["post"][v]))

            # the decision is least in metric within the same spread
            levels = index[job["perm"]].reshape(-1)
            row = np.flatnonzero(np.all(cand == levels[None, :], axis=1))
            decision_wrong += int(len(row) != 1 or metric[row[0]] - np.min(metric) > 16 * (bound - 0.5))

    for snr_db in SNR_DB:
        line = ", ".join(f"{kind} {worst[(snr_db, kind)][1]:.3f} / {worst[(snr_db, kind)][2]:.3f}"
                         for kind in ("random", "strong"))
        print(f"  {name} {snr_db:2d} dB, worst L_APP / extrinsic difference in codes: {line}")
    measured = max(w[0] for w in worst.values())
    check(over == 0 and total == len(jobs) * vectors,
          f"{name} L_APP and extrinsic LLRs at search K {SEARCH_K} within the bound of exhaustive "
          f"double-precision max-log over {total} vectors, 0 to 20 dB: {over} beyond, worst "
          f"{measured:.3f} codes, least margin {slack:.3f} codes")
    check(near_saturation == 0, f"{name} PEDs and metrics below 15/16 of saturation ({near_saturation} "
          f"vectors above, largest {100 * fill:.0f}% of the range)")
    check(option_wrong == 0, f"{name} output LLRs follow the extrinsic option ({option_wrong} differ)")
    check(decision_wrong == 0, f"{name} hard decisions least in metric within the bound "
          f"({decision_wrong} of {total} beyond)")
    return measured


def zero_priors(rng, channels, vectors, extrinsic):
    """A job whose priors are all zero gives the LLRs of the same job without
    the prior option (interface specification, A priori LLRs), at the block's own K
    decision."""
    differ = total = 0
    for name, (n, m, mod) in SHAPES.items():
        mods = [mod] * n
        zero = np.zeros((vectors, hx_cli.llr_count(mods)), dtype=int)
        plain, prior = [], []
        for _ in range(channels):
            h = fl.rayleigh(rng, m, n)
            idx = fl.random_symbols(rng, mods, vectors)
            y = fl.symbols_unit(mods, idx) @ h.T + fl.awgn(rng, (vectors, m), n * 0.1)
            plain.append(hx_cli.job_text(h, y, n * 0.1, mods, k=10))
            prior.append(hx_cli.job_text(h, y, n * 0.1, mods, k=10, la=zero, extrinsic=extrinsic))
        for a, b in zip(hx_cli.parse(hx_cli.run(plain), n, m), hx_cli.parse(hx_cli.run(prior), n, m)):
            for (ia, la), (ib, lb) in zip(a["vectors"], b["vectors"]):
                total += 1
                differ += int(not (np.array_equal(ia, ib) and np.array_equal(la, lb)))
    option = "extrinsic" if extrinsic else "a posteriori"
    check(differ == 0, f"all-zero priors with {option} output give the output without the prior option "
          f"({differ} of {total} vectors differ)")


CHECKS = ["exhaustive", "zero-post", "zero-ext"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--channels", type=int, default=12, help="channels per shape, SNR and prior kind")
    parser.add_argument("--vectors", type=int, default=16)
    parser.add_argument("--only", nargs="+", choices=CHECKS, default=CHECKS)
    args = parser.parse_args()

    # each check has a generator of its own, so its inputs do not depend on the others
    measured = 0.0
    if "exhaustive" in args.only:
        rng = np.random.default_rng([args.seed, 3])
        measured = max(run_shape(rng, name, True, args.channels, args.vectors) for name in SHAPES)
    if "zero-post" in args.only:
        zero_priors(np.random.default_rng([args.seed, 4]), args.channels, args.vectors, False)
    if "zero-ext" in args.only:
        zero_priors(np.random.default_rng([args.seed, 5]), args.channels, args.vectors, True)
    worst = f", worst difference {measured:.3f} codes" if "exhaustive" in args.only else ""
    print(f"{'FAIL' if failures else 'PASS'}: model with priors against double precision, "
          f"{' '.join(c for c in CHECKS if c in args.only)}{worst} ({len(failures)} failing)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
