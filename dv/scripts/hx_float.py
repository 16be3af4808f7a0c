import itertools

import numpy as np
import scipy.linalg

# CONSTELLATIONS
# Odd-integer PAM grid per real axis, energy of the complex symbol on the grid
MOD_BITS = {0: 1, 1: 2, 2: 3, 3: 4, 4: 5}
GRID_ENERGY = {0: 2.0, 1: 10.0, 2: 42.0, 3: 170.0, 4: 682.0}


def pam_levels(mod):
    p = 2 << mod
    return np.arange(-(p - 1), p, 2, dtype=float)


def gray(u):
    return u ^ (u >> 1)


def bits_of_index(mod, index):
    """Bits of PAM index (level -(P-1) + 2 index), most significant first."""
    nb = MOD_BITS[mod]
    code = gray(index)
    return [(code >> (nb - 1 - b)) & 1 for b in range(nb)]


def random_symbols(rng, mods, count):
    """PAM indices, shape (count, n, 2) with axis 2 = (I, Q)."""
    n = len(mods)
    idx = np.zeros((count, n, 2), dtype=int)
    for s, mod in enumerate(mods):
        idx[:, s, :] = rng.integers(0, 2 << mod, size=(count, 2))
    return idx


def symbols_unit(mods, idx):
    """Complex unit-energy symbols from PAM indices."""
    out = np.zeros(idx.shape[:2], dtype=complex)
    for s, mod in enumerate(mods):
        p = 2 << mod
        scale = 1.0 / np.sqrt(GRID_ENERGY[mod])
        re = (2 * idx[:, s, 0] - (p - 1)) * scale
        im = (2 * idx[:, s, 1] - (p - 1)) * scale
        out[:, s] = re + 1j * im
    return out


def bits_of(mods, idx):
    """Bit array per vector, stream order, I bits then Q bits, MSB first."""
    rows = []
    for v in range(idx.shape[0]):
        row = []
        for s, mod in enumerate(mods):
            row += bits_of_index(mod, int(idx[v, s, 0]))
            row += bits_of_index(mod, int(idx[v, s, 1]))
        rows.append(row)
    return np.array(rows, dtype=int)


# CHANNELS


def rayleigh(rng, m, n):
    return (rng.standard_normal((m, n)) + 1j * rng.standard_normal((m, n))) / np.sqrt(2)


def exponential_correlation(size, rho):
    k = np.arange(size)
    return rho ** np.abs(k[:, None] - k[None, :])


def kronecker(rng, m, n, rho_rx, rho_tx):
    rr = scipy.linalg.sqrtm(exponential_correlation(m, rho_rx)).real
    rt = scipy.linalg.sqrtm(exponential_correlation(n, rho_tx)).real
    return rr @ rayleigh(rng, m, n) @ rt


def awgn(rng, shape, sigma2):
    return np.sqrt(sigma2 / 2) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


# SORTED MMSE QR


def sorted_mmse_qr(h, sigma2):
    """Returns perm, R (n x n, real positive diagonal) and Q1 (m x n) with
    [H; sigma I] P = Q R and Q1 the H rows of Q."""
    m, n = h.shape
    aug = np.vstack([h, np.sqrt(sigma2) * np.eye(n)])
    q = aug.astype(complex).copy()
    r = np.zeros((n, n), dtype=complex)
    perm = list(range(n))
    for k in range(n):
        norms = [np.linalg.norm(q[:, j]) ** 2 for j in range(k, n)]
        j = k + int(np.argmin(norms))
        q[:, [k, j]] = q[:, [j, k]]
        r[:, [k, j]] = r[:, [j, k]]
        perm[k], perm[j] = perm[j], perm[k]
        r[k, k] = np.linalg.norm(q[:, k])
        q[:, k] /= r[k, k]
        for l in range(k + 1, n):
            r[k, l] = np.vdot(q[:, k], q[:, l])
            q[:, l] -= r[k, l] * q[:, k]
    return np.array(perm), r, q[:m, :]


def condition_number(h):
    s = np.linalg.svd(h, compute_uv=False)
    return np.inf if s[-1] == 0 else s[0] / s[-1]


# DETECTION ON THE INTEGER GRID
# Real-valued decomposition: real level 2c is Re of detection column c and
# 2c+1 its Im; levels are searched from the top (2n-1) down.


def real_r(r):
    n = r.shape[0]
    rr = np.zeros((2 * n, 2 * n))
    for a in range(n):
        for b in range(n):
            x, y = r[a, b].real, r[a, b].imag
            rr[2 * a, 2 * b] = x
            rr[2 * a, 2 * b + 1] = -y
            rr[2 * a + 1, 2 * b] = y
            rr[2 * a + 1, 2 * b + 1] = x
    return rr


def kbest(rr, z, levels, k):
    """Exact K-best over real levels, top first, for a batch of rotated
    vectors z (v x size). levels[j] holds the PAM values of real level j.
    Returns the surviving paths (v x K x size) and their distances (v x K),
    ascending, ties to the lower parent and then the lower child."""
    count, size = z.shape
    paths = np.zeros((count, 1, size))
    peds = np.zeros((count, 1))
    for j in range(size - 1, -1, -1):
        values = levels[j]
        base = z[:, j][:, None] - paths[:, :, j + 1:] @ rr[j, j + 1:]
        d = base[:, :, None] - rr[j, j] * values[None, None, :]
        child = (peds[:, :, None] + d * d).reshape(count, -1)
        order = np.argsort(child, axis=1, kind="stable")[:, :k]
        parent = order // len(values)
        paths = np.take_along_axis(paths, parent[:, :, None], axis=1)
        paths[:, :, j] = values[order % len(values)]
        peds = np.take_along_axis(child, order, axis=1)
    return paths, peds


def float_kbest_detect(h, y, sigma2, mods, k):
    """Double-precision sorted MMSE QR and K-best with the MMSE bias removed
    from the final list. Returns the hard decisions as PAM indices (v, n, 2)
    in original stream order."""
    m, n = h.shape
    perm, r, q1 = sorted_mmse_qr(h, sigma2)
    dmods = [mods[p] for p in perm]
    scale = np.array([np.sqrt(GRID_ENERGY[d]) for d in dmods])
    rr = real_r(r / scale[None, :])
    levels = []
    for c in range(n):
        levels += [pam_levels(dmods[c])] * 2
    energy = np.repeat([GRID_ENERGY[d] for d in dmods], 2)
    zr = y @ q1.conj()
    z = np.zeros((y.shape[0], 2 * n))
    z[:, 0::2] = zr.real
    z[:, 1::2] = zr.imag
    paths, peds = kbest(rr, z, levels, k)
    metrics = peds - sigma2 * np.sum(paths**2 / energy, axis=2)
    best = paths[np.arange(y.shape[0]), np.argmin(metrics, axis=1)]
    out = np.zeros((y.shape[0], n, 2), dtype=int)
    for c in range(n):
        p = 2 << dmods[c]
        out[:, perm[c], 0] = np.round((best[:, 2 * c] + p - 1) / 2).astype(int)
        out[:, perm[c], 1] = np.round((best[:, 2 * c + 1] + p - 1) / 2).astype(int)
    return out


def exhaustive_ml(h, y, mods):
    """Exhaustive ML hard decision per vector, as PAM indices (v, n, 2)."""
    m, n = h.shape
    axes = []
    for mod in mods:
        p = 2 << mod
        axes += [range(p), range(p)]
    combos = np.array(list(itertools.product(*axes)), dtype=int)
    idx = combos.reshape(-1, n, 2)
    cand = symbols_unit(mods, idx)
    out = np.zeros((y.shape[0], n, 2), dtype=int)
    for v in range(y.shape[0]):
        dist = np.sum(np.abs(y[v][None, :] - cand @ h.T) ** 2, axis=1)
        out[v] = idx[int(np.argmin(dist))]
    return out
