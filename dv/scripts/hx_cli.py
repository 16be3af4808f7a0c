import os
import subprocess

import numpy as np

SAMPLE_SCALE = 2048.0
SIGMA2_SCALE = 2.0**18
CLI = os.environ.get("HX_MODEL_CLI", "build/model/hx_model_cli")


def quantize(x):
    """Complex values to Q4.11 integer pairs, saturated."""
    re = np.clip(np.round(np.real(x) * SAMPLE_SCALE), -32768, 32767).astype(int)
    im = np.clip(np.round(np.imag(x) * SAMPLE_SCALE), -32768, 32767).astype(int)
    return re, im


def sigma2_code(sigma2):
    return int(min(max(round(sigma2 * SIGMA2_SCALE), 0), (1 << 24) - 1))


def job_text(h, y, sigma2, mods, k=10, policy=0, k_low=2, k_high=12, kappa_th=0x0A00, sic=0,
             ltv=12288, htv=49152, scale=0x20, clip=64, command="job", search_k=None, la=None,
             extrinsic=False):
    """One job for the model's command-line driver. h is m x n, y is v x m.
    command "qual" sets the report option and adds the job's report line.
    search_k keeps that many survivors at every level in place of the K
    decision, a model-only search that may exceed the block's K cap.
    la (v x B integer codes, output order) sets the prior option, and
    extrinsic its extrinsic option."""
    if command not in ("job", "cond", "qual"):
        raise ValueError(f"unknown driver command {command}")
    m, n = h.shape
    count = 0 if y is None else y.shape[0]
    head = [command] if search_k is None else ["wide", search_k]
    if la is not None:
        if command == "cond":
            raise ValueError("a cond job takes no priors")
        head = ["prior", int(bool(extrinsic))] + head
    fields = head + [n, m, sigma2_code(sigma2), policy, k, k_low, k_high, kappa_th, sic,
              ltv, htv, scale, clip, count] + list(mods)
    hr, hi = quantize(h.T)
    for c in range(n):
        for a in range(m):
            fields += [hr[c, a], hi[c, a]]
    if count:
        yr, yi = quantize(y)
        for v in range(count):
            for a in range(m):
                fields += [yr[v, a], yi[v, a]]
    if la is not None:
        la = np.asarray(la, dtype=int)
        if la.shape != (count, llr_count(mods)) or la.min(initial=0) < -128 or la.max(initial=0) > 127:
            raise ValueError("a priori LLRs must be v x B codes from -128 to 127")
        fields += list(la.reshape(-1))
    return " ".join(str(int(f)) if not isinstance(f, str) else f for f in fields)


def llr_count(mods):
    """B, the LLRs of one vector."""
    return sum(2 * (mod + 1) for mod in mods)


def run(jobs):
    """Runs the driver over job lines and returns its parsed output lines."""
    if not os.path.exists(CLI):
        raise FileNotFoundError(f"model driver {CLI} is missing")
    done = subprocess.run([CLI], input="\n".join(jobs) + "\n", capture_output=True, text=True,
                          check=False)
    if done.returncode != 0:
        raise RuntimeError(f"model driver failed: {done.stderr.strip()}")
    return [line.split() for line in done.stdout.splitlines()]


def parse(lines, n, m):
    """Groups driver output into jobs: dicts with qr, ctx and vectors, and
    for a qual job "report" as (SNR codes, EVM codes) by original stream.
    A prior job also has "f" and "rr", the tree's real R by real level as
    integers of 2^-11, and per vector "yhat" (integers of 2^-11 by real level),
    "post" and "ext", the a posteriori and extrinsic LLRs."""
    jobs = []
    for words in lines:
        kind, values = words[0], [int(w) for w in words[1:]]
        if kind == "qr":
            jobs.append({"vectors": []})
            offs = n * (n - 1) // 2
            pos = 0
            perm = values[pos:pos + n]
            pos += n
            diag = values[pos:pos + n]
            pos += n
            off = values[pos:pos + 2 * offs]
            pos += 2 * offs
            qh = values[pos:pos + 2 * n * m]
            pos += 2 * n * m
            r = np.zeros((n, n), dtype=complex)
            for k in range(n):
                r[k, k] = diag[k]
            idx = 0
            for k in range(n):
                for l in range(k + 1, n):
                    r[k, l] = off[2 * idx] + 1j * off[2 * idx + 1]
                    idx += 1
            q = np.array(qh[0::2]) + 1j * np.array(qh[1::2])
            jobs[-1].update(perm=np.array(perm), r=r / 2048.0,
                            qh=q.reshape(n, m) / 16384.0, inv_sigma2=values[pos] / 1024.0)
        elif kind == "ctx":
            if not jobs or "kappa" in jobs[-1]:
                jobs.append({"vectors": []})
            jobs[-1].update(kappa=values[0] / 256.0, kappa_code=values[0], chan_k=values[1],
                            singular=values[2])
        elif kind == "vec":
            index = np.array(values[1:1 + 2 * n]).reshape(n, 2)
            count = values[1 + 2 * n]
            llr = np.array(values[2 + 2 * n:2 + 2 * n + count])
            jobs[-1]["vectors"].append((index, llr))
        elif kind == "rtree":
            size = values[1]
            jobs[-1].update(f=values[0], rr=np.array(values[2:2 + size * size]).reshape(size, size),
                            yhat=[], post=[], ext=[])
        elif kind in ("yhat", "post", "ext"):
            start = 1 if kind == "yhat" else 2
            jobs[-1][kind].append(np.array(values[start:]))
        elif kind == "report":
            jobs[-1]["report"] = (values[:8], values[8:16])
    return jobs
