"""IRC channel set and corners of the 16-antenna build."""

import numpy as np

import corners
import reference

# Interference channel set with M from 9 to 16, ten of every sixteen PRBs at 16 x 8, 16 x 4 or 12 x 6
IRC_RX16_SEED = 2167
IRC_RX16_SHAPES = [(16, 8), (16, 4), (12, 6), (16, 8), (9, 1), (16, 2), (13, 8), (16, 8), (10, 3),
                   (16, 4), (11, 5), (12, 6), (14, 7), (16, 8), (15, 4), (16, 1)]
MAX_STREAMS = 8

# Corners at 16 antennas
IRC_RX16_CORNER_SEED = 4067


def interference_set(count, num_re, seed=IRC_RX16_SEED):
    """The 16-antenna interference set: yields (index, PRB) on the fixed seed.

    The draws follow the 8-antenna set, with 1 to 8 interfering streams.
    """
    for index in range(count):
        rng = np.random.default_rng([seed, index])
        m, n = IRC_RX16_SHAPES[index % len(IRC_RX16_SHAPES)]
        rho_rx, rho_tx = [(0.0, 0.0), (0.5, 0.5), (0.9, 0.9), (0.9, 0.5)][
            (index // len(IRC_RX16_SHAPES)) % 4]
        qm = int(rng.choice([2, 4, 6, 8]))
        snr_db = rng.uniform(0.0, 30.0)
        occasions = int(rng.integers(1, 3))
        streams = int(rng.integers(1, MAX_STREAMS + 1))
        inr_db = rng.uniform(-10.0, 30.0, streams)
        rho_interferer = float(rng.choice(reference.IRC_CORRELATIONS))
        estimated = bool(rng.integers(2))
        step_db = 0.0
        if occasions == 2 and rng.integers(2):
            step_db = rng.uniform(10.0, 30.0) * rng.choice([-1.0, 1.0])
            snr_db = rng.uniform(abs(step_db), 30.0)
        yield index, reference.interference_prb(rng, m, n, qm, snr_db, num_re, occasions, streams,
                                                inr_db, rho_rx, rho_tx, rho_interferer, estimated,
                                                step_db)


def corner_prbs():
    """IRC corner PRBs at 12 and 16 antennas on fixed seeds."""
    cases = []

    def rng_of(index):
        return np.random.default_rng([IRC_RX16_CORNER_SEED, index])

    def channel(rng, m, n, amplitude, occasions=1):
        return [reference.make_channel(rng, m, n) * amplitude for _ in range(occasions)]

    # Zero covariance, and one with no positive diagonal entry
    rng = rng_of(0)
    h = channel(rng, 16, 8, 2048.0, 2)
    cases.append(corners._irc_prb("zero_r_16x8", rng, 16, 8, 4, np.zeros((16, 16)), h,
                                  4.0 * np.eye(16), mode="ZERO", mmse_s2=0))
    rng = rng_of(1)
    h = channel(rng, 16, 4, 2048.0)
    r = -(2.0**16) * np.eye(16)
    r[5, 2] = r[2, 5] = 2.0**15
    cases.append(corners._irc_prb("negative_diagonal_all_16x4", rng, 16, 4, 6, r, h,
                                  2.0**16 * np.eye(16), mode="ZERO", mmse_s2=0))

    # Rank-one covariance: one interferer, no noise. The rounding residue below the floored
    # pivots makes a later pivot indefinite, so the PRB takes the diagonal rule, and the float
    # reference takes it too.
    rng = rng_of(2)
    h = channel(rng, 16, 4, 1024.0, 2)
    a = reference.make_channel(rng, 16, 1)[:, 0] * 4096.0
    prb = corners._irc_prb("rank_one_r_16x4", rng, 16, 4, 4, np.outer(a, a.conj()), h,
                           np.zeros((16, 16)), interferer=a, mode="DIAGONAL")
    prb["rounding_diagonal"] = True
    cases.append(prb)

    # Indefinite covariance of the review in the first three antennas
    rng = rng_of(3)
    h = channel(rng, 16, 8, 2048.0, 2)
    r = 2.0**20 * np.eye(16)
    r[:3, :3] = 2.0**20 * np.array([[1, 2, 0], [2, 1, 2], [0, 2, 1]])
    cases.append(corners._irc_prb("indefinite_r_16x8", rng, 16, 8, 6, r, h, 2.0**20 * np.eye(16),
                                  mode="DIAGONAL"))

    # One negative diagonal entry
    rng = rng_of(4)
    h = channel(rng, 16, 8, 1024.0)
    b = reference.make_channel(rng, 16, 4) * 1024.0
    r = b @ b.conj().T + 2.0**16 * np.eye(16)
    r[9, 9] = -r[9, 9]
    cases.append(corners._irc_prb("negative_diagonal_16x8", rng, 16, 8, 4, r, h, 2.0**16 * np.eye(16),
                                  mode="DIAGONAL"))

    # Scaled identity against the MMSE task with the same noise
    for index, (m, n, s2) in enumerate([(16, 8, 65536), (12, 6, 300000), (16, 1, 5000000)]):
        rng = rng_of(5 + index)
        h = channel(rng, m, n, 2048.0, 2)
        cases.append(corners._irc_prb(f"scaled_identity_r_{m}x{n}_s2_{s2}", rng, m, n, 8, s2 * np.eye(m),
                                      h, s2 * np.eye(m), mode="CHOLESKY", mmse_s2=s2))

    # 16 x 8 with eight strong interferers
    rng = rng_of(8)
    h = channel(rng, 16, 8, 2048.0, 2)
    b = reference.make_channel(rng, 16, 8, 0.5) * 8192.0
    noise = 2.0**14 * np.eye(16)
    cases.append(corners._irc_prb("interferers_16x8_8_streams", rng, 16, 8, 6, b @ b.conj().T + noise, h,
                                  b @ b.conj().T + noise, mode="CHOLESKY"))
    return cases
