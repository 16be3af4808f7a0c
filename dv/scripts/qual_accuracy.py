#!/usr/bin/env python3
import argparse
import multiprocessing
import sys

import numpy as np

import hx_cli
import hx_float as fl

# REQUIREMENT
WITHIN_DB = 0.5
MIN_WITHIN = 0.99
MAX_ERROR_DB = 1.0

# Report fields: dB of code 0, code step, dB of code 255
FIELDS = {
    "SNR": (-10.0, 0.25, 53.75),
    "EVM": (-60.0, 0.25, 3.75),
}

VECTORS = 16
SIGMA2_MIN_CODE = 16
MOD_NAMES = ["QPSK", "16-QAM", "64-QAM", "256-QAM", "1024-QAM"]
CHANNELS = ("Rayleigh", "correlated")
RHO_RANGE = (0.5, 0.9)

# JOB PLAN
# SNR is the received power per antenna over the noise, n / sigma^2, as in ber.py.
# A modulation of None draws every stream's modulation on its own.
GRID_SNR_DB = np.arange(0.0, 40.1, 5.0)
GRID_MODS = (0, 1, 2, 3, 4, None)
GRID_JOBS = {8: 6, 4: 12}
HIGH_SNR_DB = np.arange(30.0, 40.1, 2.5)
HIGH_MODS = (3, 4)
HIGH_JOBS = {8: 3, 4: 6}
WEAK_SNR_DB = (20.0, 30.0, 40.0)
WEAK_MODS = (0, 1, 2, 3, 4)
WEAK_JOBS = {8: 4, 4: 4}
WEAK_TARGET_DB = (-3.0, 3.0)

CHUNK_JOBS = 40
SNR_BANDS = (-np.inf, 0.0, 10.0, 20.0, 30.0, 40.0, np.inf)


def plan():
    """Every job as (group, streams, channel, modulation, SNR), numbered by
    its place in the list."""
    jobs = []
    for n in GRID_JOBS:
        for kind in CHANNELS:
            for mod in GRID_MODS:
                for snr in GRID_SNR_DB:
                    jobs += [("grid", n, kind, mod, snr)] * GRID_JOBS[n]
            for mod in HIGH_MODS:
                for snr in HIGH_SNR_DB:
                    jobs += [("high", n, kind, mod, snr)] * HIGH_JOBS[n]
            for mod in WEAK_MODS:
                for snr in WEAK_SNR_DB:
                    jobs += [("weak", n, kind, mod, snr)] * WEAK_JOBS[n]
    return jobs


def draw(seed, number, job):
    """Quantized H and y, sigma^2, modulations and the weak stream (or -1) of
    one job, from its own generator."""
    group, n, kind, mod, snr = job
    rng = np.random.default_rng([seed, number])
    mods = list(rng.integers(0, 5, size=n)) if mod is None else [mod] * n
    if kind == "Rayleigh":
        h = fl.rayleigh(rng, n, n)
    else:
        rho_rx, rho_tx = rng.uniform(*RHO_RANGE, size=2)
        h = fl.kronecker(rng, n, n, rho_rx, rho_tx)
    sigma2 = n * 10 ** (-snr / 10)
    weak = -1
    if group == "weak":
        # Scale one column so that its stream, detected last with every other
        # stream cancelled, has an SNR of about a²|h|²/σ² near 0 dB.
        weak = int(rng.integers(n))
        target = 10 ** (rng.uniform(*WEAK_TARGET_DB) / 10)
        h[:, weak] *= np.sqrt(target * sigma2 / np.sum(np.abs(h[:, weak]) ** 2))
    idx = fl.random_symbols(rng, mods, VECTORS)
    y = fl.symbols_unit(mods, idx) @ h.T + fl.awgn(rng, (VECTORS, n), sigma2)
    hr, hi = hx_cli.quantize(h)
    yr, yi = hx_cli.quantize(y)
    return (hr + 1j * hi) / hx_cli.SAMPLE_SCALE, (yr + 1j * yi) / hx_cli.SAMPLE_SCALE, sigma2, mods, weak


def model_sigma2(sigma2):
    return max(hx_cli.sigma2_code(sigma2), SIGMA2_MIN_CODE) / hx_cli.SIGMA2_SCALE


def reference(h, y, sigma2, mods, perm, decisions):
    """Double-precision SNR and EVM in dB per original stream, from the QR of
    [H; σI] with the columns in the model's order and the model's decisions
    (PAM indices, vectors x streams x (I, Q))."""
    m, n = h.shape
    aug = np.vstack([h[:, perm], np.sqrt(sigma2) * np.eye(n)])
    q, r = np.linalg.qr(aug)
    phase = np.diag(r) / np.abs(np.diag(r))
    r = r * phase.conj()[:, None]
    q1 = q[:m] * phase[None, :]
    yhat = y @ q1.conj()
    symbols = fl.symbols_unit(mods, decisions)[:, perm]
    error = np.sum(np.abs(yhat - symbols @ r.T) ** 2, axis=0)
    power = np.abs(np.diag(r)) ** 2
    snr = np.full(n, -np.inf)
    evm = np.full(n, -np.inf)
    with np.errstate(divide="ignore", invalid="ignore"):
        snr[perm] = 10 * np.log10(power / sigma2 - 1)
        evm[perm] = 10 * np.log10(error / (len(decisions) * power))
    return np.nan_to_num(snr, nan=-np.inf), evm


def run_chunk(task):
    """Runs one chunk of same-shape jobs through the model and returns a row
    per stream: job number, stream, detection column, modulation, weak flag,
    SNR and EVM of the model, SNR and EVM of the reference."""
    seed, numbers, jobs = task
    n = jobs[0][1]
    drawn = [draw(seed, number, job) for number, job in zip(numbers, jobs)]
    lines = [hx_cli.job_text(h, y, sigma2, mods, command="qual") for h, y, sigma2, mods, _ in drawn]
    results = hx_cli.parse(hx_cli.run(lines), n, n)
    if len(results) != len(jobs):
        raise RuntimeError(f"model returned {len(results)} jobs for {len(jobs)}")
    rows = []
    for number, (h, y, sigma2, mods, weak), result in zip(numbers, drawn, results):
        decisions = np.array([index for index, _ in result["vectors"]])
        if len(decisions) != VECTORS or "report" not in result:
            raise RuntimeError(f"job {number}: model output is incomplete")
        perm = result["perm"]
        ref_snr, ref_evm = reference(h, y, model_sigma2(sigma2), mods, perm, decisions)
        snr_codes, evm_codes = result["report"]
        column = np.argsort(perm)
        for k in range(n):
            rows.append((number, k, column[k], mods[k], k == weak,
                         FIELDS["SNR"][0] + FIELDS["SNR"][1] * snr_codes[k],
                         FIELDS["EVM"][0] + FIELDS["EVM"][1] * evm_codes[k],
                         ref_snr[k], ref_evm[k]))
    return rows


def summary(label, error):
    if len(error) == 0:
        return f"  {label:<22} {0:>7}"
    within = np.mean(np.abs(error) <= WITHIN_DB)
    worst = error[np.argmax(np.abs(error))]
    return (f"  {label:<22} {len(error):>7} {100 * within:>9.2f}% {np.mean(error):>+8.3f} "
            f"{worst:>+8.3f}")


def band_name(low, high):
    if low == -np.inf:
        return f"below {high:g} dB"
    if high == np.inf:
        return f"{low:g} dB and above"
    return f"{low:g} to {high:g} dB"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--workers", type=int, default=2)
    parser.add_argument("--cases", type=int, default=20, help="failing streams listed per field")
    args = parser.parse_args()

    jobs = plan()
    tasks = []
    for n in GRID_JOBS:
        numbers = [i for i, job in enumerate(jobs) if job[1] == n]
        for start in range(0, len(numbers), CHUNK_JOBS):
            part = numbers[start:start + CHUNK_JOBS]
            tasks.append((args.seed, part, [jobs[i] for i in part]))
    with multiprocessing.Pool(args.workers) as pool:
        rows = [row for chunk in pool.map(run_chunk, tasks) for row in chunk]

    number = np.array([row[0] for row in rows])
    stream = np.array([row[1] for row in rows])
    column = np.array([row[2] for row in rows])
    mod = np.array([row[3] for row in rows])
    weak = np.array([row[4] for row in rows])
    model = {"SNR": np.array([row[5] for row in rows]), "EVM": np.array([row[6] for row in rows])}
    ref = {"SNR": np.array([row[7] for row in rows]), "EVM": np.array([row[8] for row in rows])}
    group = np.array([jobs[i][0] for i in number])
    shape = np.array([jobs[i][1] for i in number])

    print(f"seed {args.seed}, {len(jobs)} jobs of {VECTORS} vectors, {len(rows)} streams, fixed K = 10")
    print(f"  grid: 8x8 and 4x4, Rayleigh and correlated (rho {RHO_RANGE[0]} to {RHO_RANGE[1]}), "
          f"QPSK to 1024-QAM and mixed, {GRID_SNR_DB[0]:g} to {GRID_SNR_DB[-1]:g} dB, "
          f"{np.sum(group == 'grid')} streams")
    print(f"  high: 256-QAM and 1024-QAM at {HIGH_SNR_DB[0]:g} to {HIGH_SNR_DB[-1]:g} dB, "
          f"{np.sum(group == 'high')} streams")
    print(f"  weak: one stream a job near 0 dB SNR, jobs at {', '.join(f'{s:g}' for s in WEAK_SNR_DB)} dB, "
          f"{np.sum(weak)} weak streams")
    print("Error is model less double precision, over streams whose reference value is in the field's range.")

    failed = False
    for field, (low, step, high) in FIELDS.items():
        inside = (ref[field] >= low) & (ref[field] <= high)
        error = model[field] - ref[field]
        print()
        print(f"{field} (field {low:g} to {high:g} dB)")
        print(f"  {'streams':<22} {'counted':>7} {'within ' + str(WITHIN_DB):>10} {'mean':>8} {'worst':>8}")
        print(summary("all", error[inside]))
        for name in ("8x8", "4x4"):
            print(summary(name, error[inside & (shape == int(name[0]))]))
        for g in ("grid", "high"):
            print(summary(f"{g} jobs", error[inside & (group == g)]))
        print(summary("weak streams", error[inside & weak]))
        for code, name in enumerate(MOD_NAMES):
            print(summary(name, error[inside & (mod == code)]))
        for b in range(len(SNR_BANDS) - 1):
            in_band = (ref["SNR"] >= SNR_BANDS[b]) & (ref["SNR"] < SNR_BANDS[b + 1])
            print(summary("SNR " + band_name(SNR_BANDS[b], SNR_BANDS[b + 1]), error[inside & in_band]))

        counted = error[inside]
        within = np.mean(np.abs(counted) <= WITHIN_DB) if len(counted) else 0.0
        worst = np.max(np.abs(counted)) if len(counted) else np.inf
        ok_within = within >= MIN_WITHIN
        ok_worst = worst <= MAX_ERROR_DB
        print(f"{'PASS' if ok_within else 'FAIL'} {field}: {100 * within:.2f}% within {WITHIN_DB} dB "
              f"(target {100 * MIN_WITHIN:g}%)")
        print(f"{'PASS' if ok_worst else 'FAIL'} {field}: worst error {worst:.3f} dB (limit {MAX_ERROR_DB} dB)")
        if ok_within and ok_worst:
            continue
        failed = True
        beyond = np.flatnonzero(inside & (np.abs(error) > (MAX_ERROR_DB if ok_within else WITHIN_DB)))
        beyond = beyond[np.argsort(-np.abs(error[beyond]))]
        print(f"  {len(beyond)} streams beyond {MAX_ERROR_DB if ok_within else WITHIN_DB} dB, "
              f"worst {min(len(beyond), args.cases)}:")
        print("    seed    job  stream  column  group  shape  channel     modulation  job SNR  model  reference")
        for i in beyond[:args.cases]:
            _, n, kind, _, snr = jobs[number[i]]
            print(f"    {args.seed:>4} {number[i]:>6} {stream[i]:>7} {column[i]:>7}  {group[i]:<5}  {n}x{n}    "
                  f"{kind:<10}  {MOD_NAMES[mod[i]]:<10}  {snr:>7.1f}  {model[field][i]:>+6.2f}  "
                  f"{ref[field][i]:>+9.3f}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
