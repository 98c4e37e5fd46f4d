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


def round_parts(values, limit):
    """Round parts to integers in -limit - 1 to limit; returns them and the count of clipped parts."""
    re = np.rint(values.real)
    im = np.rint(values.imag)
    clipped = int(np.sum(np.abs(re) > limit) + np.sum(np.abs(im) > limit))
    re = np.clip(re, -limit - 1, limit)
    im = np.clip(im, -limit - 1, limit)
    return re + 1j * im, clipped


def quantize(values):
    """Round to 16-bit parts; returns the values and the count of clipped parts."""
    return round_parts(values, FULL_SCALE)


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
    """Max-log LLRs in natural-log units, positive for bit 0.

    x is RE x N, or any shape ending in N, and sinr broadcasts against it.
    """
    bits, points = constellation(qm)
    dist = np.abs(x[..., None] - points[None, None, :]) ** 2
    llr = np.empty(x.shape + (qm,))
    for b in range(qm):
        d0 = np.min(np.where(bits[:, b] == 0, dist, np.inf), axis=-1)
        d1 = np.min(np.where(bits[:, b] == 1, dist, np.inf), axis=-1)
        llr[..., b] = (d1 - d0) * sinr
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
    return round_parts(cov_lower(r), INT32_MAX)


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


def effective_covariance(h_list, lower, m, diagonal=False):
    """Covariance that the block's limits turn R into, in float, with the PRB mode and flags.

    The pivot floor adds to a diagonal entry exactly what its pivot lacks, so the
    floored factor is the Cholesky factor of R plus a diagonal. The noise floor of
    the whitened MMSE step then scales it per task. diagonal=True applies the
    diagonal rule, for a PRB that the model's rounding made indefinite.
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
            if pivot < -floor or diagonal:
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


# Channel set changing within the slot, 30 kHz subcarrier spacing
INTERP_SEED = 2047
INTERP_SHAPES = [(4, 4), (8, 8), (2, 2), (3, 3), (8, 4), (4, 2), (1, 1), (2, 1), (5, 3), (7, 7),
                 (8, 2), (6, 6)]
INTERP_CORRELATIONS = [(0.0, 0.0), (0.5, 0.5), (0.9, 0.9), (0.9, 0.5)]

# The same set for the 16-antenna build, MMSE only because IRC above 8 antennas has no arithmetic yet
INTERP_RX16_SEED = 2063
INTERP_RX16_SHAPES = [(16, 8), (16, 4), (12, 6), (16, 2), (16, 8), (9, 3), (16, 6), (12, 6), (16, 1),
                      (14, 7), (16, 4), (11, 5)]
DOPPLER_HZ = [0.0, 100.0, 200.0, 300.0, 400.0, 500.0]
SLOT_SECONDS = 0.5e-3
SLOT_SYMBOLS = 14
DMRS_SYMBOLS = (2, 11)
DATA_SYMBOLS = (0, 1, 3, 4, 5, 6, 7, 8, 9, 10, 12, 13)
RE_PER_SYMBOL = 2
SINUSOIDS = 16
WEIGHT_ONE = 128

# A type 1 DMRS gives each layer 6 REs of a PRB to estimate H from
ESTIMATE_RES = 6


def interp_weights(dmrs=DMRS_SYMBOLS, data=DATA_SYMBOLS):
    """WEIGHT[s] of each data symbol, rounded half up and limited to 0 to 128."""
    t0, t1 = dmrs
    return np.array([min(max(int(np.floor(WEIGHT_ONE * (t - t0) / (t1 - t0) + 0.5)), 0), WEIGHT_ONE)
                     for t in data])


def weight_words(weights):
    """Descriptor words 16 to 19 holding WEIGHT[0] to WEIGHT[13]."""
    words = [0, 0, 0, 0]
    for s, weight in enumerate(weights):
        words[s // 4] |= int(weight) << (8 * (s % 4))
    return words


def nearest_split(weights):
    """SPLIT that gives every data symbol the filter of its nearer occasion."""
    return int(np.sum(np.asarray(weights) < WEIGHT_ONE // 2))


def jakes_taps(rng, shape, doppler_hz, times):
    """Unit-power Rayleigh taps that change in time, one sum of sinusoids per tap.

    Each tap sums SINUSOIDS paths with equally spaced arrival angles turned by
    a random offset, and random phases, so that its autocorrelation follows
    J0(2 pi fd tau). Returns an array of len(times) x shape.
    """
    offset = rng.uniform(0.0, 2 * np.pi / SINUSOIDS, shape + (1,))
    angles = 2 * np.pi * np.arange(SINUSOIDS) / SINUSOIDS + offset
    phases = rng.uniform(0.0, 2 * np.pi, shape + (SINUSOIDS,))
    shifts = 2 * np.pi * doppler_hz * np.cos(angles)
    arg = shifts[None, ...] * np.asarray(times).reshape((-1,) + (1,) * (len(shape) + 1)) + phases[None, ...]
    return np.sum(np.exp(1j * arg), axis=-1) / np.sqrt(SINUSOIDS)


def doppler_prb(rng, m, n, qm, snr_db, doppler_hz, rho_rx, rho_tx, estimated, streams=0, inr_db=(),
                rho_interferer=0.0):
    """One PRB of a slot whose channel changes between the symbols, in the integer scale.

    H at the two occasions is exact or estimated from ESTIMATE_RES REs of the
    disturbance. With streams > 0 the PRB is an IRC PRB: interferers with a
    fixed channel add to the noise, and R is exact or estimated from
    RESIDUAL_SAMPLES samples, like H.
    """
    noise_var = 10 ** (-snr_db / 10)
    times = np.arange(SLOT_SYMBOLS) * SLOT_SECONDS / SLOT_SYMBOLS
    white = jakes_taps(rng, (m, n), doppler_hz, times)
    channels = sqrtm_psd(exp_corr(m, rho_rx)) @ white @ sqrtm_psd(exp_corr(n, rho_tx))

    interferer = np.zeros((m, 0), dtype=complex)
    if streams:
        interferer = make_channel(rng, m, streams, rho_interferer, 0.0)
        interferer = interferer * np.sqrt(noise_var * 10 ** (np.asarray(inr_db) / 10))[None, :]

    def disturbance(count):
        symbols = rng.standard_normal((count, streams)) + 1j * rng.standard_normal((count, streams))
        noise = rng.standard_normal((count, m)) + 1j * rng.standard_normal((count, m))
        return (symbols @ interferer.T + noise * np.sqrt(noise_var)) / np.sqrt(2)

    # Take H at the occasions, exact or estimated
    h_occ = [channels[t] for t in DMRS_SYMBOLS]
    if estimated:
        h_occ = [h + np.mean(disturbance(ESTIMATE_RES * n).reshape(n, ESTIMATE_RES, m), axis=1).T
                 for h in h_occ]

    # Send the data symbols
    bits, points = constellation(qm)
    codes = rng.integers(0, 1 << qm, size=(len(DATA_SYMBOLS), RE_PER_SYMBOL, n))
    y = np.stack([points[codes[s]] @ channels[t].T + disturbance(RE_PER_SYMBOL)
                  for s, t in enumerate(DATA_SYMBOLS)])

    # Form the covariance of the disturbance
    r = None
    if streams:
        if estimated:
            residual = disturbance(RESIDUAL_SAMPLES)
            r = residual.T @ residual.conj() / RESIDUAL_SAMPLES
        else:
            r = interferer @ interferer.conj().T + noise_var * np.eye(m)

    # Scale by the mean received power over the slot
    rx_power = np.mean(np.sum(np.abs(channels[list(DATA_SYMBOLS)]) ** 2, axis=2))
    rx_power += np.mean(np.real(np.diag(interferer @ interferer.conj().T))) if streams else 0.0
    rx_power += noise_var
    scale = Y_RMS / np.sqrt(rx_power / 2)
    clipped = 0
    h_int = []
    for h in h_occ:
        values, count = quantize(h * scale)
        h_int.append(values)
        clipped += count
    y_int, count = quantize(y * scale)
    clipped += count
    prb = {
        "h": h_int,
        "y": y_int,
        "s2": int(min(max(round(noise_var * scale**2), 0), 2**32 - 1)),
        "r": None,
        "codes": codes,
        "points": points[codes],
        "bits": bits[codes],
        "clipped": clipped,
        "cov_clipped": 0,
        "m": m,
        "n": n,
        "qm": qm,
        "snr_db": snr_db,
        "doppler_hz": doppler_hz,
        "rho": (rho_rx, rho_tx),
        "estimated": estimated,
        "streams": streams,
        "inr_db": list(inr_db),
        "rho_interferer": rho_interferer,
    }
    if streams:
        prb["r"], prb["cov_clipped"] = quantize_cov(r * scale**2)
    return prb


def doppler_set(count, seed=INTERP_SEED, irc_share=0.25, shapes=INTERP_SHAPES):
    """The interpolation channel set: yields (index, PRB) on the fixed seed.

    Doppler, shape, correlation and the kind of H cycle with the index, so
    every Doppler value gets the same mix. About irc_share of the PRBs carry
    one or two interferers at -10 to 20 dB INR and are detected by IRC.
    """
    for index in range(count):
        rng = np.random.default_rng([seed, index])
        doppler_hz = DOPPLER_HZ[index % len(DOPPLER_HZ)]
        m, n = shapes[(index // len(DOPPLER_HZ)) % len(shapes)]
        block = len(DOPPLER_HZ) * len(shapes)
        rho_rx, rho_tx = INTERP_CORRELATIONS[(index // block) % len(INTERP_CORRELATIONS)]
        estimated = bool((index // (block * len(INTERP_CORRELATIONS))) % 2)
        qm = int(rng.choice([2, 4, 6, 8]))
        snr_db = rng.uniform(0.0, 30.0)
        streams = 0
        inr_db = ()
        rho_interferer = 0.0
        if rng.random() < irc_share:
            streams = int(rng.integers(1, 3))
            inr_db = rng.uniform(-10.0, 20.0, streams)
            rho_interferer = float(rng.choice(IRC_CORRELATIONS))
        yield index, doppler_prb(rng, m, n, qm, snr_db, doppler_hz, rho_rx, rho_tx, estimated, streams,
                                 inr_db, rho_interferer)


def occasion_filter(h, s2, r=None):
    """Unbiased filter, MSE and SINR of one occasion: MMSE on s2, or IRC on the full R."""
    if r is None:
        return mmse(h, float(s2))
    return irc(h, r)


def interp_reference(prb, weights, dead, noise=None):
    """Float detection of a PRB with the filters and SINRs of its occasions mixed per symbol.

    dead holds the model's dead flags per occasion and layer. A layer dead in
    either occasion is zeroed in symbols with 0 < a < 128, and one dead in the
    chosen occasion where a is 0 or 128. noise, if given, replaces s2 with a
    noise variance per occasion. Returns x (symbols x RE x N), the mixed SINR
    (symbols x N), the zeroed layer-symbols (symbols x N) and the per-occasion
    filters and SINRs.
    """
    r = None if prb["r"] is None else cov_full(prb["r"], prb["m"])
    dead = np.asarray(dead, dtype=bool)
    filters = []
    sinrs = []
    for t, h in enumerate(prb["h"]):
        # Clear the rows of dead layers, which no symbol uses
        if np.all(dead[t]):
            g = np.zeros((prb["n"], prb["m"]), dtype=complex)
            sinr = np.zeros(prb["n"])
        else:
            with np.errstate(divide="ignore", invalid="ignore"):
                g, _, sinr = occasion_filter(h, prb["s2"] if noise is None else noise[t], r)
            g = np.where(dead[t][:, None], 0.0, g)
            sinr = np.where(dead[t], 0.0, sinr)
        filters.append(g)
        sinrs.append(sinr)
    share = np.asarray(weights, dtype=float)[:, None] / WEIGHT_ONE
    g_mix = (1 - share)[..., None] * filters[0][None] + share[..., None] * filters[1][None]
    sinr_mix = (1 - share) * sinrs[0][None, :] + share * sinrs[1][None, :]

    # Apply the dead-layer rule
    a = np.asarray(weights)[:, None]
    zeroed = np.where(a == 0, dead[0][None, :],
                      np.where(a == WEIGHT_ONE, dead[1][None, :], dead[0][None, :] | dead[1][None, :]))
    g_mix = np.where(zeroed[..., None], 0.0, g_mix)
    sinr_mix = np.where(zeroed, 0.0, sinr_mix)
    x = np.einsum("snm,srm->srn", g_mix, prb["y"])
    return x, sinr_mix, zeroed, filters, sinrs
