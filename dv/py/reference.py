"""Channels, floating-point MMSE and max-log references."""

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
