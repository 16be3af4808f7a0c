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


# A PRIORI LLRS
# LLRs are positive for bit 0. Natural units are nats; an LLR code is the
# natural value times the set's LLR scale (llr_scale / 16).


def j_function(sigma):
    """Mutual information of a consistent Gaussian LLR of variance sigma^2
    with its bit."""
    if sigma <= 0:
        return 0.0
    mean = sigma * sigma / 2
    x = np.linspace(mean - 12 * sigma, mean + 12 * sigma, 8001)
    pdf = np.exp(-((x - mean) ** 2) / (2 * sigma * sigma)) / np.sqrt(2 * np.pi * sigma * sigma)
    return 1.0 - np.sum(pdf * np.logaddexp(0.0, -x)) * (x[1] - x[0]) / np.log(2.0)


def j_inverse(mi):
    low, high = 0.0, 20.0
    for _ in range(60):
        mid = (low + high) / 2
        if j_function(mid) < mi:
            low = mid
        else:
            high = mid
    return (low + high) / 2


def consistent_priors(rng, bits, mi, scale):
    """A priori LLR codes for a bit array: mean +mu on bit 0 and -mu on bit 1,
    variance 2 mu, in nats, with mu from the J-function for mutual
    information mi; then times scale, rounded and saturated to +-127."""
    mu = j_inverse(mi) ** 2 / 2
    natural = mu * (1 - 2 * bits) + np.sqrt(2 * mu) * rng.standard_normal(bits.shape)
    return np.clip(np.round(natural * scale), -127, 127).astype(int)


def output_offsets(mods):
    """First LLR position of each original stream."""
    return np.concatenate([[0], np.cumsum([2 * MOD_BITS[mod] for mod in mods])[:-1]]).astype(int)


def level_labels(mod):
    """Label bits (P x b) of each PAM index, most significant first."""
    return np.array([bits_of_index(mod, u) for u in range(2 << mod)], dtype=int)


def level_penalties(la, perm, mods):
    """Max-log prior penalty of every PAM index on every real level, in the
    units of la (v x B, output order). Level 2c is the I axis of detection
    column c and 2c + 1 its Q axis. Returns (v, 2n, P) for a common P."""
    n = len(perm)
    pam = {2 << mods[o] for o in perm}
    if len(pam) != 1:
        raise ValueError("level penalties need one PAM size on every level")
    offsets = output_offsets(mods)
    out = np.zeros((la.shape[0], 2 * n, pam.pop()))
    for c, stream in enumerate(perm):
        mod = mods[stream]
        labels = level_labels(mod)
        nb = MOD_BITS[mod]
        for axis in range(2):
            prior = la[:, offsets[stream] + axis * nb + np.arange(nb)]
            wrong = labels[None, :, :] != (prior[:, None, :] < 0)
            out[:, 2 * c + axis, :] = np.sum(wrong * np.abs(prior)[:, None, :], axis=2)
    return out


def kbest_prior(rr, z, values, penalty, k):
    """The prior-mode K-best of the tree in floating point, for a batch of
    vectors each with its own real R (v x size x size, metric units) and
    rotated vector z (v x size). values holds the PAM values of every level
    and penalty (v x size x P) each symbol's prior penalty. Per parent, the
    first child is the nearest symbol (a midpoint tie to the lower one), each
    side is visited outward and the next child is the side head of lesser
    full metric (down on a tie). Each parent keeps one contender, K times
    the least contender (lower parent on a tie) survives and its parent's
    contender moves on. Returns the surviving PAM indices (v x K x size) and
    their full metrics (v x K)."""
    count, size = z.shape
    pam = len(values)
    rows = np.arange(count)
    paths = np.zeros((count, 1, size), dtype=int)
    metric = np.zeros((count, 1))
    for j in range(size - 1, -1, -1):
        k_in = paths.shape[1]
        chosen = values[paths[:, :, j + 1:]]
        base = z[:, j][:, None] - np.einsum("vps,vs->vp", chosen, rr[:, j, j + 1:])
        diag = np.maximum(rr[:, j, j], 0.0)[:, None]
        full = (metric[:, :, None] + (base[:, :, None] - diag[:, :, None] * values[None, None, :]) ** 2
                + penalty[:, j, None, :])
        bounds = diag[:, :, None] * (2 * np.arange(pam - 1) - pam + 2)[None, None, :]
        first = np.sum(base[:, :, None] > bounds, axis=2)

        head = first.copy()
        head_metric = np.take_along_axis(full, head[:, :, None], axis=2)[:, :, 0]
        up = first + 1
        down = first - 1
        k_out = min(k, k_in * pam)
        parent = np.zeros((count, k_out), dtype=int)
        symbol = np.zeros((count, k_out), dtype=int)
        survivor = np.zeros((count, k_out))
        for pick in range(k_out):
            best = np.argmin(head_metric, axis=1)
            parent[:, pick] = best
            symbol[:, pick] = head[rows, best]
            survivor[:, pick] = head_metric[rows, best]

            # the winner's next child
            u_up = up[rows, best]
            u_down = down[rows, best]
            m_up = np.where(u_up < pam, full[rows, best, np.minimum(u_up, pam - 1)], np.inf)
            m_down = np.where(u_down >= 0, full[rows, best, np.maximum(u_down, 0)], np.inf)
            take_down = (u_down >= 0) & (m_down <= m_up)
            done = (u_up >= pam) & (u_down < 0)
            head[rows, best] = np.where(take_down, u_down, u_up)
            head_metric[rows, best] = np.where(done, np.inf, np.where(take_down, m_down, m_up))
            down[rows, best] = u_down - take_down
            up[rows, best] = u_up + (~take_down & ~done)

        paths = np.take_along_axis(paths, parent[:, :, None], axis=1)
        paths[:, :, j] = symbol
        metric = survivor
    return paths, metric


def float_prior_detect(channels, vectors, sigma2, mods, k, la, scale):
    """Double-precision sorted MMSE QR and prior-mode K-best of the tree for
    a list of channels (m x n) with their received vectors (v x m) and a
    priori LLR codes (v x B each, output order, at LLR scale scale). The
    metric is ||y_hat - R s||^2 / sigma^2 with the MMSE R, plus the max-log
    prior penalties in nats. The decision is the least metric less the MMSE
    bias ||s||^2 over the final list. Returns PAM indices (total v, n, 2) in
    original stream order."""
    n = len(mods)
    values = pam_levels(mods[0])
    if any(mod != mods[0] for mod in mods):
        raise ValueError("the prior-mode search takes one modulation on every stream")
    energy = GRID_ENERGY[mods[0]]
    rr_all, z_all, pen_all, perms = [], [], [], []
    for h, y, codes in zip(channels, vectors, la):
        perm, r, q1 = sorted_mmse_qr(h, sigma2)
        rr = real_r(r / np.sqrt(energy)) / np.sqrt(sigma2)
        zr = (y @ q1.conj()) / np.sqrt(sigma2)
        z = np.zeros((y.shape[0], 2 * n))
        z[:, 0::2] = zr.real
        z[:, 1::2] = zr.imag
        rr_all.append(np.broadcast_to(rr, (y.shape[0],) + rr.shape))
        z_all.append(z)
        pen_all.append(level_penalties(codes / scale, perm, mods))
        perms.append(np.broadcast_to(perm, (y.shape[0], n)))
    rr = np.concatenate(rr_all)
    z = np.concatenate(z_all)
    perm = np.concatenate(perms)
    paths, metric = kbest_prior(rr, z, values, np.concatenate(pen_all), k)
    level_values = values[paths]
    final = metric - np.sum(level_values ** 2, axis=2) / energy
    best = paths[np.arange(z.shape[0]), np.argmin(final, axis=1)]
    out = np.zeros((z.shape[0], n, 2), dtype=int)
    rows = np.arange(z.shape[0])
    for c in range(n):
        out[rows, perm[:, c], 0] = best[:, 2 * c]
        out[rows, perm[:, c], 1] = best[:, 2 * c + 1]
    return out
