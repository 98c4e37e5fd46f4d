"""Channels, floating-point MMSE and IRC, and max-log references."""

import numpy as np
import scipy.linalg
from py3gpp import nrSymbolModulate

MOD_NAMES = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}
FULL_SCALE = 32767
Y_RMS = 4096.0


def constellation(qm):
    """Points of every bit pattern, row c holding bits b(0) first, from py3gpp."""
    codes = np.arange(1 << qm)
    bits = ((codes[:, None] >> np.arange(qm)[None, :]) & 1).astype(int)
    points = nrSymbolModulate(bits.reshape(-1), MOD_NAMES[qm].lower())
    return bits, np.asarray(points)


def exp_corr(size, rho):
    index = np.arange(size)
    return rho ** np.abs(index[:, None] - index[None, :])


def sqrtm_psd(matrix):
    values, vectors = np.linalg.eigh(matrix)
    return vectors @ np.diag(np.sqrt(np.maximum(values, 0))) @ vectors.conj().T


def make_channel(rng, m, n, rho_rx=0.0, rho_tx=0.0, spread_db=0.0):
    """Rayleigh channel with unit-power entries, Kronecker correlation and layer powers."""
    white = (rng.standard_normal((m, n)) + 1j * rng.standard_normal((m, n))) / np.sqrt(2)
    h = sqrtm_psd(exp_corr(m, rho_rx)) @ white @ sqrtm_psd(exp_corr(n, rho_tx))
    if spread_db > 0 and n > 1:
        gains_db = -rng.uniform(0, spread_db, n)
        gains_db[rng.integers(n)] = 0.0
        gains_db[rng.integers(n)] = -spread_db
        h = h * 10 ** (gains_db / 20)[None, :]
    return h


def quantize(values):
    """Round to 16-bit parts; returns the values and the count of clipped parts."""
    re = np.rint(values.real)
    im = np.rint(values.imag)
    clipped = int(np.sum(np.abs(re) > FULL_SCALE) + np.sum(np.abs(im) > FULL_SCALE))
    re = np.clip(re, -FULL_SCALE - 1, FULL_SCALE)
    im = np.clip(im, -FULL_SCALE - 1, FULL_SCALE)
    return re + 1j * im, clipped


def make_task(rng, m, n, qm, snr_db, num_re, rho_rx=0.0, rho_tx=0.0, spread_db=0.0):
    """One task in the integer scale of the block: y = H x + n with 16-bit parts.

    SNR is the ratio of the mean channel entry power to the noise variance, and
    the common scale puts the received samples at an rms of Y_RMS per part.
    """
    h = make_channel(rng, m, n, rho_rx, rho_tx, spread_db)
    noise_var = 10 ** (-snr_db / 10)
    bits, points = constellation(qm)
    codes = rng.integers(0, 1 << qm, size=(num_re, n))
    x = points[codes]
    noise = (rng.standard_normal((num_re, m)) + 1j * rng.standard_normal((num_re, m)))
    y = x @ h.T + noise * np.sqrt(noise_var / 2)

    # Common scale for H and y
    rx_power = np.mean(np.sum(np.abs(h) ** 2, axis=1)) + noise_var
    scale = Y_RMS / np.sqrt(rx_power / 2)
    h_int, clip_h = quantize(h * scale)
    y_int, clip_y = quantize(y * scale)
    s2 = int(min(max(round(noise_var * scale**2), 0), 2**32 - 1))
    return {
        "h": h_int,
        "y": y_int,
        "s2": s2,
        "codes": codes,
        "bits": bits[codes],
        "clipped": clip_h + clip_y,
        "m": m,
        "n": n,
        "qm": qm,
        "snr_db": snr_db,
        "rho": (rho_rx, rho_tx),
        "spread_db": spread_db,
    }


def mmse(h, s2):
    """Unbiased MMSE filter, per-layer MSE and SINR in double precision."""
    n = h.shape[1]
    hh = h.conj().T
    w = np.linalg.solve(hh @ h + s2 * np.eye(n), hh)
    d = np.real(np.diag(w @ h))
    mse = 1.0 - d
    with np.errstate(divide="ignore"):
        sinr = d / mse
    return w / d[:, None], mse, sinr


def sqrt_mmse(h, s2):
    """Unbiased filter and MSE read from the QR of [H; sigma I], as the block forms them."""
    m, n = h.shape
    sigma = np.sqrt(s2)
    q, r = scipy.linalg.qr(np.vstack([h, sigma * np.eye(n)]), mode="economic")
    signs = np.sign(np.real(np.diag(r)))
    q = q * signs[None, :]
    q1 = q[:m, :]
    q2 = q[m:, :]
    mse = np.sum(np.abs(q2) ** 2, axis=1)
    g = (q2 @ q1.conj().T) / sigma
    return g / (1 - mse)[:, None], mse


def maxlog_llr(x, sinr, qm):
    """Max-log LLRs in natural-log units, positive for bit 0; x is RE x N."""
    bits, points = constellation(qm)
    dist = np.abs(x[..., None] - points[None, None, :]) ** 2
    llr = np.empty(x.shape + (qm,))
    for b in range(qm):
        d0 = np.min(np.where(bits[:, b] == 0, dist, np.inf), axis=-1)
        d1 = np.min(np.where(bits[:, b] == 1, dist, np.inf), axis=-1)
        llr[..., b] = (d1 - d0) * sinr[None, :]
    return llr


# Interference channel set
IRC_SEED = 2031
IRC_SHAPES = [(m, n) for m in range(1, 9) for n in range(1, m + 1)] + [(4, 4), (8, 8)]
IRC_CORRELATIONS = [0.0, 0.5, 0.9]
RESIDUAL_SAMPLES = 24
INT32_MAX = 2**31 - 1


def lower_index(i, j):
    """Position of entry (i, j), j <= i, in the stored lower triangle."""
    return i * (i + 1) // 2 + j


def cov_lower(r):
    """Lower triangle of R row by row, as stored in the covariance item."""
    m = r.shape[0]
    return np.array([r[i, j] for i in range(m) for j in range(i + 1)])


def cov_full(lower, m):
    """Hermitian R from its stored lower triangle; the imaginary part of the diagonal is dropped."""
    r = np.zeros((m, m), dtype=complex)
    for i in range(m):
        for j in range(i):
            r[i, j] = lower[lower_index(i, j)]
            r[j, i] = np.conj(lower[lower_index(i, j)])
        r[i, i] = np.real(lower[lower_index(i, i)])
    return r


def quantize_cov(r):
    """Round the lower triangle of R to signed 32-bit parts; returns it and the clipped part count."""
    lower = cov_lower(r)
    re = np.rint(lower.real)
    im = np.rint(lower.imag)
    clipped = int(np.sum(np.abs(re) > INT32_MAX) + np.sum(np.abs(im) > INT32_MAX))
    re = np.clip(re, -INT32_MAX - 1, INT32_MAX)
    im = np.clip(im, -INT32_MAX - 1, INT32_MAX)
    return re + 1j * im, clipped


def irc(h, r):
    """Unbiased IRC filter, per-layer MSE and SINR in double precision; R is the covariance of n."""
    n = h.shape[1]
    hh = h.conj().T
    r_inv_h = np.linalg.solve(r, h)
    error = np.linalg.inv(hh @ r_inv_h + np.eye(n))
    g = error @ r_inv_h.conj().T
    mse = np.real(np.diag(error))
    with np.errstate(divide="ignore"):
        sinr = 1.0 / mse - 1.0
    return g / (1.0 - mse)[:, None], mse, sinr


def sqrt_irc(h, r):
    """Unbiased IRC filter and MSE by SciPy's Cholesky whitening and the QR of [L^-1 H; I]."""
    factor = scipy.linalg.cholesky(r, lower=True)
    whitened = scipy.linalg.solve_triangular(factor, h, lower=True)
    g, mse = sqrt_mmse(whitened, 1.0)
    return scipy.linalg.solve_triangular(factor, g.conj().T, lower=True, trans="C").conj().T, mse


def effective_covariance(h_list, lower, m):
    """Covariance that the block's limits turn R into, in float, with the PRB mode and flags.

    The pivot floor adds to a diagonal entry exactly what its pivot lacks, so the
    floored factor is the Cholesky factor of R plus a diagonal. The noise floor of
    the whitened MMSE step then scales it per task.
    """
    diag = np.array([int(np.real(lower[lower_index(i, i)])) for i in range(m)])
    d_max = int(diag.max())
    if d_max <= 0:
        mode, floored = "ZERO", False
        base = None
    else:
        e = (46 - d_max.bit_length()) // 2
        floor = (d_max * 4**e // 2**20) / 4**e
        r = cov_full(lower, m)
        factor = np.zeros((m, m), dtype=complex)
        mode, floored = "CHOLESKY", False
        for i in range(m):
            for j in range(i):
                factor[i, j] = (r[i, j] - factor[i, :j] @ factor[j, :j].conj()) / factor[j, j]
            pivot = np.real(r[i, i]) - np.sum(np.abs(factor[i, :i]) ** 2)
            if pivot < -floor:
                mode = "DIAGONAL"
                break
            if pivot < floor:
                pivot, floored = floor, True
            factor[i, i] = np.sqrt(pivot)
        if mode == "DIAGONAL":
            base = np.diag(np.maximum(diag.astype(float), floor)).astype(complex)
        else:
            base = factor @ factor.conj().T

    # Noise floor of the whitened task
    covariances = []
    for h in h_list:
        if base is None:
            power = float(np.max(np.sum(np.abs(h) ** 2, axis=0)))
            covariances.append(power * 2.0**-20 * np.eye(m))
            continue
        factor = np.linalg.cholesky(base)
        whitened = np.linalg.solve(factor, h)
        power = float(np.max(np.sum(np.abs(whitened) ** 2, axis=0)))
        covariances.append(max(1.0, power * 2.0**-20) * base)
    return covariances, mode, floored


def interference_prb(rng, m, n, qm, snr_db, num_re, occasions, streams, inr_db, rho_rx, rho_tx,
                     rho_interferer, estimated, step_db):
    """One IRC PRB in the integer scale of the block.

    Each occasion t has y_t = H_t x + H_I x_I + n. The interferers' channel H_I
    and the noise are shared by the occasions, so the PRB has one covariance R.
    Occasion 1 is step_db stronger than occasion 0, and the stronger one is at
    the given SNR.
    """
    noise_var = 10 ** (-snr_db / 10)
    channels = [make_channel(rng, m, n, rho_rx, rho_tx) for _ in range(occasions)]
    if step_db:
        weaker = 0 if step_db > 0 else 1
        channels[weaker] = channels[weaker] * 10 ** (-abs(step_db) / 20)
    interferer = make_channel(rng, m, streams, rho_interferer, 0.0)
    interferer = interferer * np.sqrt(noise_var * 10 ** (np.asarray(inr_db) / 10))[None, :]

    def disturbance(count):
        symbols = (rng.standard_normal((count, streams)) + 1j * rng.standard_normal((count, streams)))
        noise = rng.standard_normal((count, m)) + 1j * rng.standard_normal((count, m))
        return (symbols @ interferer.T + noise * np.sqrt(noise_var)) / np.sqrt(2)

    # Exact or estimated covariance
    if estimated:
        residual = disturbance(RESIDUAL_SAMPLES)
        r = residual.T @ residual.conj() / RESIDUAL_SAMPLES
    else:
        r = interferer @ interferer.conj().T + noise_var * np.eye(m)

    # Data REs
    bits, points = constellation(qm)
    codes = [rng.integers(0, 1 << qm, size=(num_re, n)) for _ in range(occasions)]
    ys = [points[codes[t]] @ channels[t].T + disturbance(num_re) for t in range(occasions)]

    # Common scale from the stronger occasion
    rx_power = max(np.mean(np.sum(np.abs(h) ** 2, axis=1)) for h in channels)
    rx_power += np.mean(np.real(np.diag(interferer @ interferer.conj().T))) + noise_var
    scale = Y_RMS / np.sqrt(rx_power / 2)
    clipped = 0
    h_int = []
    y_int = []
    for t in range(occasions):
        values, count = quantize(channels[t] * scale)
        h_int.append(values)
        clipped += count
        values, count = quantize(ys[t] * scale)
        y_int.append(values)
        clipped += count
    r_lower, count = quantize_cov(r * scale**2)
    return {
        "h": h_int,
        "y": y_int,
        "r": r_lower,
        "codes": codes,
        "bits": [bits[c] for c in codes],
        "clipped": clipped,
        "cov_clipped": count,
        "m": m,
        "n": n,
        "qm": qm,
        "snr_db": snr_db,
        "occasions": occasions,
        "streams": streams,
        "inr_db": list(inr_db),
        "rho": (rho_rx, rho_tx, rho_interferer),
        "estimated": estimated,
        "step_db": step_db,
    }


def interference_set(count, num_re, seed=IRC_SEED):
    """The interference channel set: yields (index, PRB) on the fixed seed.

    Half the channels with two occasions get a step of 10 to 30 dB, either way,
    between the norms of their occasions, and both occasions stay within the
    SNR range of 0 to 30 dB.
    """
    for index in range(count):
        rng = np.random.default_rng([seed, index])
        m, n = IRC_SHAPES[index % len(IRC_SHAPES)]
        rho_rx, rho_tx = [(0.0, 0.0), (0.5, 0.5), (0.9, 0.9), (0.9, 0.5)][
            (index // len(IRC_SHAPES)) % 4]
        qm = int(rng.choice([2, 4, 6, 8]))
        snr_db = rng.uniform(0.0, 30.0)
        occasions = int(rng.integers(1, 3))
        streams = int(rng.integers(1, 5))
        inr_db = rng.uniform(-10.0, 30.0, streams)
        rho_interferer = float(rng.choice(IRC_CORRELATIONS))
        estimated = bool(rng.integers(2))
        step_db = 0.0
        if occasions == 2 and rng.integers(2):
            step_db = rng.uniform(10.0, 30.0) * rng.choice([-1.0, 1.0])
            snr_db = rng.uniform(abs(step_db), 30.0)
        yield index, interference_prb(rng, m, n, qm, snr_db, num_re, occasions, streams, inr_db,
                                      rho_rx, rho_tx, rho_interferer, estimated, step_db)
