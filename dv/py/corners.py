#!/usr/bin/env python3
"""Corner channels: model against floating point at the floored noise."""

import argparse
import pathlib
import sys

import numpy as np

import accuracy
import oyx_model
import reference

CASES = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases" / "corner_tasks.txt"
CASES_RX16 = CASES.with_name("corner_tasks_rx16.txt")
MSE_BOUND = 1e-3
ERROR_BOUND_DB = -40.0
X_LIMIT = 128.0
TARGET_SIGNS = 0.999

# Known corner figures: worst layer x error of a task, in dB of Es, and its bound
KNOWN_FIGURES = [
    ("two equal columns at small noise", "equal_columns_4x4_noise1", -9.1),
    ("column below the smallest scaling shift at zero noise",
     "column_below_smallest_shift_noise0", -14.5),
]
FIGURE_TOLERANCE_DB = 0.5

# The same kinds of corner at 16 antennas, whose figures have no bound yet
RX16_FIGURES = [
    ("two equal columns at small noise", "equal_columns_16x8_noise1"),
    ("column below the smallest scaling shift at zero noise", "column_below_smallest_shift_16x4_noise0"),
]


def read_cases(path):
    """Tasks of corner_tasks.txt as dictionaries."""
    tasks = []
    lines = [line.split() for line in path.read_text().splitlines() if line and not line.startswith("#")]
    for index in range(0, len(lines), 3):
        head, h_line, y_line = lines[index], lines[index + 1], lines[index + 2]
        name = head[1]
        m, n, qm, s2, num_re, floored, singular = (int(value) for value in head[2:9])
        h = np.array(h_line[1:], dtype=float).reshape(m, n, 2)
        y = np.array(y_line[1:], dtype=float).reshape(num_re, m, 2)
        tasks.append({
            "name": name,
            "h": h[..., 0] + 1j * h[..., 1],
            "y": y[..., 0] + 1j * y[..., 1],
            "s2": s2,
            "qm": qm,
            "floored": bool(floored),
            "singular": bool(singular),
        })
    return tasks


def floored_noise(h, s2):
    """Noise variance the block uses, in the integer scale."""
    power_max = float(np.max(np.sum(np.abs(h) ** 2, axis=0)))
    return max(float(s2), power_max * 2.0**-20)


def compare_layers(task, out):
    """Per-layer comparison; returns pass, the layers whose x error is above the bound and the
    worst x error in dB."""
    h, y = task["h"], task["y"]
    sigma2 = floored_noise(h, task["s2"])
    hh = h.conj().T
    w = np.linalg.solve(hh @ h + sigma2 * np.eye(h.shape[1]), hh)
    d = np.real(np.diag(w @ h))
    mse_ref = 1 - d
    mse_model = out["mse"] / 2.0**24
    with np.errstate(divide="ignore", invalid="ignore"):
        sinr_db = 10 * np.log10(d / mse_ref)
        x_ref = (y @ w.T) / d[None, :]
    x_model = out["x"] / 256.0

    ok = True
    loose = []
    worst = -np.inf
    for k in range(h.shape[1]):
        err = np.mean(np.abs(x_model[:, k] - x_ref[:, k]) ** 2) if d[k] > 1e-9 else 0.0
        err_db = 10 * np.log10(err) if err > 0 else -np.inf
        inside = np.all(np.abs(x_ref[:, k].real) < X_LIMIT) and np.all(np.abs(x_ref[:, k].imag) < X_LIMIT)
        layer_ok = abs(mse_model[k] - mse_ref[k]) <= MSE_BOUND
        note = "" if inside else " (float x beyond the range of x)"
        if d[k] > 1e-9 and inside:
            worst = max(worst, err_db)
        if d[k] > 1e-9 and inside and err_db > ERROR_BOUND_DB:
            note = f" (x error above {ERROR_BOUND_DB:.0f} dB)"
            loose.append(f"{task['name']}, layer {k}: {err_db:.1f} dB")
        print(f"  layer {k}: mse {mse_model[k]:.6f} float {mse_ref[k]:.6f}, report "
              f"{out['report'][k] / 16:.2f} float SINR {sinr_db[k]:.2f} dB, exponent "
              f"{out['exponent'][k]}, x error {err_db:.1f} dB{note}  {'pass' if layer_ok else 'FAIL'}")
        ok = ok and layer_ok
    return ok, loose, worst


def print_loose(label, loose):
    print(f"{label}: {len(loose)} layers with x error above {ERROR_BOUND_DB:.0f} dB of Es, "
          "not counted as failures:")
    for line in loose:
        print(f"  {line}")


IRC_CORNER_SEED = 4051
IRC_RE = 48

# Known IRC corner figures: worst layer x error of a PRB in dB of Es, checked
# like the MMSE ones instead of the MSE bound. The floored diagonal entry
# whitens its antenna about 30 dB above the others, so their rows of H~ keep
# only a few bits after the task shift.
IRC_KNOWN_FIGURES = [
    ("negative diagonal entry whitened by the floored diagonal", "negative_diagonal_4x2", -32.6),
    ("negative diagonal entry whitened by the floored diagonal, 16 antennas", "negative_diagonal_16x8",
     -19.9),
]

# Words of the factor may saturate for a nearly singular R, and for an
# indefinite R in the Cholesky pass that the diagonal rule then replaces.
# H~ and the folded row exponent must stay inside their format in every mode.
IRC_FACTOR_WORDS = [("irc_P", 24), ("irc_L", 24), ("irc_S", 24), ("irc_Wx", 24)]
IRC_OUTPUT_WORDS = [("irc_Ht", 16), ("irc_Xf_raw", 8)]


def _irc_prb(name, rng, m, n, qm, r, h_list, noise_cov, interferer=None, mode=None, floored=False,
             mmse_s2=None):
    """One corner PRB with 16-bit H and y; y gets noise of covariance noise_cov and the interferer."""
    bits, points = reference.constellation(qm)
    y_list = []
    for h in h_list:
        codes = rng.integers(0, 1 << qm, size=(IRC_RE, n))
        white = (rng.standard_normal((IRC_RE, m)) + 1j * rng.standard_normal((IRC_RE, m))) / np.sqrt(2)
        y = points[codes] @ h.T + white @ reference.sqrtm_psd(noise_cov).T
        if interferer is not None:
            symbols = (rng.standard_normal(IRC_RE) + 1j * rng.standard_normal(IRC_RE)) / np.sqrt(2)
            y = y + symbols[:, None] * interferer[None, :]
        y_list.append(reference.quantize(y)[0])
    lower, _ = reference.quantize_cov(r)
    return {
        "name": name,
        "m": m,
        "n": n,
        "qm": qm,
        "r": lower,
        "h": [reference.quantize(h)[0] for h in h_list],
        "y": y_list,
        "mode": mode,
        "irc_floored": floored,
        "mmse_s2": mmse_s2,
    }


def irc_corner_prbs():
    """IRC corner PRBs on fixed seeds."""
    cases = []

    def rng_of(index):
        return np.random.default_rng([IRC_CORNER_SEED, index])

    def channel(rng, m, n, amplitude, occasions=1):
        return [reference.make_channel(rng, m, n) * amplitude for _ in range(occasions)]

    # Zero covariance
    rng = rng_of(0)
    h = channel(rng, 4, 2, 2048.0, 2)
    cases.append(_irc_prb("zero_r_4x2", rng, 4, 2, 4, np.zeros((4, 4)), h, 4.0 * np.eye(4),
                          mode="ZERO", mmse_s2=0))

    # Rank-one covariance: one interferer, no noise
    rng = rng_of(1)
    h = channel(rng, 4, 2, 2048.0, 2)
    a = reference.make_channel(rng, 4, 1)[:, 0] * 4096.0
    cases.append(_irc_prb("rank_one_r_4x2", rng, 4, 2, 6, np.outer(a, a.conj()), h,
                          np.zeros((4, 4)), interferer=a, mode="CHOLESKY", floored=True))
    rng = rng_of(2)
    h = channel(rng, 8, 4, 1024.0)
    a = reference.make_channel(rng, 8, 1)[:, 0] * 8192.0
    cases.append(_irc_prb("rank_one_r_8x4", rng, 8, 4, 4, np.outer(a, a.conj()), h,
                          np.zeros((8, 8)), interferer=a, mode="CHOLESKY", floored=True))

    # Indefinite covariance of the review
    rng = rng_of(3)
    h = channel(rng, 3, 3, 4096.0, 2)
    r = 2.0**20 * np.array([[1, 2, 0], [2, 1, 2], [0, 2, 1]])
    cases.append(_irc_prb("indefinite_r_3x3", rng, 3, 3, 4, r, h, 2.0**20 * np.eye(3),
                          mode="DIAGONAL"))

    # Negative diagonal entries
    rng = rng_of(4)
    h = channel(rng, 4, 2, 2048.0)
    b = reference.make_channel(rng, 4, 2) * 1024.0
    r = b @ b.conj().T + 2.0**16 * np.eye(4)
    r[2, 2] = -r[2, 2]
    cases.append(_irc_prb("negative_diagonal_4x2", rng, 4, 2, 4, r, h, 2.0**16 * np.eye(4),
                          mode="DIAGONAL"))
    rng = rng_of(5)
    h = channel(rng, 4, 2, 2048.0)
    r = -(2.0**16) * np.eye(4)
    r[1, 0] = r[0, 1] = 2.0**15
    cases.append(_irc_prb("negative_diagonal_all_4x2", rng, 4, 2, 4, r, h, 2.0**16 * np.eye(4),
                          mode="ZERO", mmse_s2=0))

    # Scaled identity against the MMSE task with the same noise
    for index, (m, n, s2) in enumerate([(4, 4, 300000), (8, 8, 65536), (2, 1, 5000000)]):
        rng = rng_of(6 + index)
        h = channel(rng, m, n, 2048.0, 2)
        cases.append(_irc_prb(f"scaled_identity_r_{m}x{n}_s2_{s2}", rng, m, n, 8, s2 * np.eye(m), h,
                              s2 * np.eye(m), mode="CHOLESKY", mmse_s2=s2))

    # One antenna
    rng = rng_of(9)
    h = channel(rng, 1, 1, 4096.0, 2)
    cases.append(_irc_prb("one_antenna_1x1", rng, 1, 1, 2, np.array([[2.5e6]]), h, 2.5e6 * np.eye(1),
                          mode="CHOLESKY", mmse_s2=2500000))

    # Square shapes with interference
    for index, (m, streams) in enumerate([(2, 1), (8, 4)]):
        rng = rng_of(10 + index)
        h = channel(rng, m, m, 2048.0, 2)
        b = reference.make_channel(rng, m, streams, 0.5) * 8192.0
        noise = 2.0**14 * np.eye(m)
        cases.append(_irc_prb(f"square_{m}x{m}_{streams}_streams", rng, m, m, 4,
                              b @ b.conj().T + noise, h, b @ b.conj().T + noise, mode="CHOLESKY"))
    return cases


def irc_corners(prbs=None, seed=IRC_CORNER_SEED, label="corners IRC"):
    """Run the IRC corners, the 8-antenna set unless prbs are given; returns the failure count."""
    print(f"\n{label}: model against float IRC at the covariance and noise floors, seed "
          f"{seed}, {IRC_RE} REs per task")
    failures = 0
    for prb in irc_corner_prbs() if prbs is None else prbs:
        m, n, qm = prb["m"], prb["n"], prb["qm"]
        oyx_model.ranges_start()
        out = oyx_model.run_irc_prb(prb["r"], prb["h"], qm, prb["y"])
        table = oyx_model.ranges_stop()
        covariances, mode, floored = reference.effective_covariance(
            prb["h"], prb["r"], m, prb.get("rounding_diagonal", False))
        known = {name: figure for _, name, figure in IRC_KNOWN_FIGURES}.get(prb["name"])
        worst = -np.inf
        checks = []
        checks.append(("mode", out["mode"] == mode == prb["mode"]))
        checks.append(("IRC floored", out["irc_floored"] == floored == prb["irc_floored"]))
        print(f"{prb['name']}: {m}x{n}, {len(prb['h'])} tasks, mode {out['mode']} (float {mode}, "
              f"case {prb['mode']}), IRC_FLOORED {int(out['irc_floored'])}, IRC_DIAG "
              f"{int(out['mode'] == 'DIAGONAL')}, e {out['e']}, wa {out['wa']}, k_t {out['k']}, "
              f"noise words {out['noise']}")

        # Diagonal and zero modes leave W diagonal
        if out["mode"] != "CHOLESKY":
            off = out["wx"][np.tril_indices(m, -1)]
            checks.append(("W diagonal", not np.any(off)))

        # Word formats
        def outside(words):
            found = []
            for name, width in words:
                if name in table:
                    low, high = table[name][:2]
                    if low < -(1 << (width - 1)) or high >= 1 << (width - 1):
                        found.append(f"{name} {low} to {high}")
            return found

        factor_out = outside(IRC_FACTOR_WORDS)
        output_out = outside(IRC_OUTPUT_WORDS)
        limit = (1 << 23) - 1
        w_at_limit = int(np.sum(np.abs(out["wx"].real) >= limit) + np.sum(np.abs(out["wx"].imag) >= limit))
        may_saturate = out["irc_floored"] or out["mode"] == "DIAGONAL"
        print(f"  factor words outside 24 bits: {', '.join(factor_out) if factor_out else 'none'}"
              f"{' (allowed for this R)' if may_saturate else ''}; W parts at the limit: {w_at_limit}"
              f"; H~ and X' outside their format: {', '.join(output_out) if output_out else 'none'}")
        checks.append(("H~ and X' formats", not output_out))
        if not may_saturate:
            checks.append(("factor word formats", not factor_out))
        if not out["irc_floored"]:
            checks.append(("W parts at the limit", w_at_limit == 0))
        for t in range(len(prb["h"])):
            h, y = prb["h"][t], prb["y"][t]
            g, mse_ref, sinr_ref = reference.irc(h, covariances[t])
            x_ref = y @ g.T
            x_model = out["x"][t] / 256.0
            mse_model = out["mse"][t] / 2.0**24
            print(f"  task {t}: floored {out['floored'][t]}, singular {out['singular'][t]}, "
                  f"saturated LLRs {out['sat_count'][t]}")
            for k in range(n):
                err = np.mean(np.abs(x_model[:, k] - x_ref[:, k]) ** 2)
                err_db = 10 * np.log10(err) if err > 0 else -np.inf
                inside = np.all(np.abs(x_ref[:, k].real) < X_LIMIT) and np.all(
                    np.abs(x_ref[:, k].imag) < X_LIMIT)
                layer_ok = abs(mse_model[k] - mse_ref[k]) <= MSE_BOUND
                note = "" if inside else " (float x beyond the range of x)"
                if inside:
                    worst = max(worst, err_db)
                if inside and err_db > ERROR_BOUND_DB:
                    note = f" (x error above {ERROR_BOUND_DB:.0f} dB, not counted)"
                with np.errstate(divide="ignore"):
                    sinr_db = 10 * np.log10(sinr_ref[k])
                print(f"    layer {k}: mse {mse_model[k]:.6f} float {mse_ref[k]:.6f}, report "
                      f"{out['report'][t][k] / 16:.2f} float SINR {sinr_db:.2f} dB, exponent "
                      f"{out['exponent'][t][k]}, x error {err_db:.1f} dB{note}  "
                      f"{'pass' if layer_ok else ('known figure' if known is not None else 'FAIL')}")
                if known is None:
                    checks.append((f"task {t} layer {k} MSE", layer_ok))

            # Same result as the MMSE task with the same noise
            if prb["mmse_s2"] is not None:
                mmse = oyx_model.run_task(h, prb["mmse_s2"], qm, y)
                err = np.mean(np.abs(x_model - mmse["x"] / 256.0) ** 2)
                err_db = 10 * np.log10(err) if err > 0 else -np.inf
                exact = (np.array_equal(out["x"][t], mmse["x"]) and np.array_equal(out["llr"][t], mmse["llr"])
                         and np.array_equal(out["report"][t], mmse["report"]))
                with np.errstate(divide="ignore"):
                    report_db = np.abs(10 * np.log10(out["report"][t] / mmse["report"]))
                worst_db = float(np.max(report_db)) if np.all(mmse["report"] > 0) else np.inf
                if out["mode"] == "ZERO":
                    ok = exact
                    bound = "bit-exact"
                else:
                    ok = err_db <= ERROR_BOUND_DB and worst_db <= 0.5
                    bound = f"x at most {ERROR_BOUND_DB:.0f} dB, reports within 0.5 dB"
                print(f"    against the MMSE task at noise {prb['mmse_s2']}: x difference {err_db:.1f} dB, "
                      f"reports within {worst_db:.3f} dB, bit-exact {exact} ({bound}): "
                      f"{'pass' if ok else 'FAIL'}")
                checks.append((f"task {t} against MMSE", ok))
        if known is not None:
            bound = known + FIGURE_TOLERANCE_DB
            print(f"  worst x error {worst:.1f} dB, known {known:.1f} dB, bound {bound:.1f} dB: "
                  f"{'pass' if worst <= bound else 'FAIL, worse than known'}")
            checks.append(("known figure", worst <= bound))
        failed = [name for name, ok in checks if not ok]
        print(f"  {'pass' if not failed else 'FAIL on ' + ', '.join(failed)}")
        failures += 1 if failed else 0
    print(f"{label}: {failures} PRBs failed on mode, counters, W, word formats, MSE (bound "
          f"{MSE_BOUND}), a known figure or the MMSE comparison")
    return failures


INTERP_CORNER_SEED = 4073
INTERP_RX16_CORNER_SEED = 4091
INTERP_RE = 4


def _interp_prb(name, rng, h_pair, s2, noise_std, qm, dead):
    """One INTERP corner PRB; each data symbol sees the channel the weights interpolate."""
    m, n = h_pair[0].shape
    share = reference.interp_weights()[:, None, None] / reference.WEIGHT_ONE
    channels = (1 - share) * h_pair[0][None] + share * h_pair[1][None]
    _, points = reference.constellation(qm)
    codes = rng.integers(0, 1 << qm, size=(len(share), INTERP_RE, n))
    noise = rng.standard_normal((len(share), INTERP_RE, m)) + 1j * rng.standard_normal((len(share), INTERP_RE, m))
    y = np.einsum("srn,smn->srm", points[codes], channels) + noise * noise_std / np.sqrt(2)
    return {
        "name": name,
        "m": m,
        "n": n,
        "qm": qm,
        "h": [reference.quantize(h)[0] for h in h_pair],
        "y": reference.quantize(y)[0],
        "s2": s2,
        "r": None,
        "dead": np.array(dead, dtype=bool),
    }


def interp_corner_prbs(wide=False):
    """INTERP corner PRBs on fixed seeds: a singular occasion, and a weak live layer at weight 0.

    With wide set they have the shapes 16 x 8, 12 x 6 and 16 x 8 of the 16-antenna build.
    """
    cases = []
    seed = INTERP_RX16_CORNER_SEED if wide else INTERP_CORNER_SEED
    first, second, third = ((16, 8), (12, 6), (16, 8)) if wide else ((4, 4), (2, 2), (8, 8))

    def rng_of(index):
        return np.random.default_rng([seed, index])

    # Make one occasion singular, so every layer is dead in it
    rng = rng_of(0)
    m, n = first
    h = reference.make_channel(rng, m, n) * 2048.0
    cases.append(_interp_prb(f"singular_occasion_1_{m}x{n}", rng, [h, np.zeros((m, n))], 0, 4.0, 4,
                             [[False] * n, [True] * n]))
    rng = rng_of(1)
    m, n = second
    h = reference.make_channel(rng, m, n) * 4096.0
    cases.append(_interp_prb(f"singular_occasion_0_{m}x{n}", rng, [np.zeros((m, n)), h], 0, 4.0, 2,
                             [[True] * n, [False] * n]))

    # Put layer 3 near -36 dB SINR in occasion 0 and near +6 dB in occasion 1
    rng = rng_of(2)
    m, n = third
    s2 = 900000
    h0 = reference.make_channel(rng, m, n) * 3000.0
    h1 = reference.make_channel(rng, m, n) * 3000.0
    h0[:, 3] *= np.sqrt(s2 * 10 ** -3.6 / np.sum(np.abs(h0[:, 3]) ** 2))
    h1[:, 3] *= np.sqrt(s2 * 10 ** 0.9 / np.sum(np.abs(h1[:, 3]) ** 2))
    cases.append(_interp_prb(f"weak_layer_at_weight_0_{m}x{n}", rng, [h0, h1], s2, np.sqrt(s2), 8,
                             [[False] * n, [False] * n]))
    return cases


def interp_corners(wide=False):
    """Run the INTERP corners against the float mix at the floored noise; returns the failure count."""
    weights = reference.interp_weights()
    inner = (weights > 0) & (weights < reference.WEIGHT_ONE)
    print(f"\ncorners INTERP: model against the float mix at the floored noise, seed "
          f"{INTERP_RX16_CORNER_SEED if wide else INTERP_CORNER_SEED}, {INTERP_RE} REs per symbol, "
          f"weights {' '.join(str(w) for w in weights)}")
    failures = 0
    loose = []
    for prb in interp_corner_prbs(wide):
        m, n, qm = prb["m"], prb["n"], prb["qm"]
        out = oyx_model.run_interp_prb(prb["h"], qm, weights, prb["y"], prb["s2"])
        noise = [floored_noise(h, prb["s2"]) for h in prb["h"]]
        x_ref, sinr_mix, zeroed, _, sinrs = reference.interp_reference(prb, weights, out["dead"], noise)
        x_model = out["x"] / 256.0
        checks = [("dead flags", np.array_equal(out["dead"], prb["dead"]))]
        mask = np.broadcast_to(zeroed[:, None, :], out["x"].shape)
        quiet = not np.any(out["x"][mask]) and not np.any(out["llr"][mask])
        checks.append(("dead-layer rule", np.array_equal(out["mixed_dead"], zeroed) and quiet))
        print(f"{prb['name']}: {m}x{n}, singular {out['singular']}, floored {out['floored']}, dead layers "
              f"{int(np.sum(out['dead'][0]))} and {int(np.sum(out['dead'][1]))}, layer-symbols zeroed by "
              f"the rule {int(np.sum(zeroed[inner]))}, x and LLRs of zeroed layers zero: {quiet}")

        # Compare live layers with the float mix
        llr_ref = reference.maxlog_llr(x_ref, sinr_mix[:, None, :], qm)
        used = np.abs(llr_ref) > 1
        agree = int(np.sum((np.sign(out["llr"]) == np.sign(llr_ref)) & used))
        for k in range(n):
            live = ~zeroed[:, k]
            with np.errstate(divide="ignore"):
                sinr_db = [10 * np.log10(sinrs[t][k]) if sinrs[t][k] > 0 else -np.inf for t in range(2)]
            if not np.any(live):
                print(f"  layer {k}: zeroed in every symbol")
                continue
            # Count only the REs whose float x lies inside the range of x
            inside = (np.abs(x_ref[..., k].real) < X_LIMIT) & (np.abs(x_ref[..., k].imag) < X_LIMIT)
            figures = []
            for chosen in (live & ~inner, live & inner):
                keep = inside & chosen[:, None]
                if not np.any(keep):
                    figures.append(None)
                    continue
                err = np.mean(np.abs(x_model[..., k][keep] - x_ref[..., k][keep]) ** 2)
                figures.append(10 * np.log10(err) if err > 0 else -np.inf)
            text = ["none" if value is None else f"{value:.1f} dB" for value in figures]
            worst = max((value for value in figures if value is not None), default=-np.inf)
            beyond = int(np.sum(~inside & live[:, None]))
            note = f", {beyond} REs beyond the range of x" if beyond else ""
            if worst > ERROR_BOUND_DB:
                note += f" (x error above {ERROR_BOUND_DB:.0f} dB, not counted)"
                loose.append(f"{prb['name']}, layer {k}: {worst:.1f} dB")
            print(f"  layer {k}: float SINR {sinr_db[0]:.1f} and {sinr_db[1]:.1f} dB, live in "
                  f"{int(np.sum(live))} symbols, x error {text[0]} with a of 0 or 128 and "
                  f"{text[1]} mixed{note}")
        print(f"  LLR signs agree on {agree} of {int(np.sum(used))} bits with float |LLR| > 1")
        checks.append(("LLR signs", agree >= TARGET_SIGNS * np.sum(used)))
        failed = [name for name, ok in checks if not ok]
        print(f"  {'pass' if not failed else 'FAIL on ' + ', '.join(failed)}")
        failures += 1 if failed else 0
    print_loose("corners INTERP", loose)
    print(f"corners INTERP: {failures} PRBs failed on dead flags, the dead-layer rule or LLR signs")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--max-m", type=int, choices=[8, 16], default=8,
                        help="largest M of the build; 16 selects the corners with M from 9 to 16")
    wide = parser.parse_args().max_m == 16
    cases = CASES_RX16 if wide else CASES

    print(f"corners: model against float MMSE at the floored noise, cases from {cases.name}")
    failures = 0
    loose = []
    worst_by_task = {}
    for task in read_cases(cases):
        h = task["h"]
        out = oyx_model.run_task(h, task["s2"], task["qm"], task["y"])
        print(f"{task['name']}: {h.shape[0]}x{h.shape[1]}, floored {out['floored']}, singular "
              f"{out['singular']}, noise used {floored_noise(h, task['s2']):.4g} (programmed {task['s2']})")
        ok = out["floored"] == task["floored"] and out["singular"] == task["singular"]
        if out["singular"]:
            quiet = not np.any(out["llr"]) and not np.any(out["report"])
            print(f"  every LLR and report zero: {quiet}")
            ok = ok and quiet
        else:
            layers_ok, layer_loose, worst = compare_layers(task, out)
            ok = ok and layers_ok
            loose += layer_loose
            worst_by_task[task["name"]] = worst
        print(f"  {'pass' if ok else 'FAIL'}")
        failures += 0 if ok else 1

    print_loose("corners", loose)
    print(f"corners: {failures} failed on flags, MSE (bound {MSE_BOUND}) or singular output")

    # Print the 16-antenna figures, which have no bound yet
    for label, name in RX16_FIGURES if wide else []:
        got = worst_by_task.get(name)
        text = "missing or singular" if got is None else f"worst x error {got:.1f} dB"
        print(f"corners: {label} ({name}), {text} (information)")
        failures += 1 if got is None else 0

    # Known figures must not get worse
    worse = 0
    for label, name, figure in [] if wide else KNOWN_FIGURES:
        bound = figure + FIGURE_TOLERANCE_DB
        if name not in worst_by_task:
            print(f"corners: FAIL, {label}: task {name} is missing or singular")
            worse += 1
            continue
        got = worst_by_task[name]
        ok = got <= bound
        print(f"corners: {label} ({name}), worst x error {got:.1f} dB, known {figure:.1f} dB, "
              f"bound {bound:.1f} dB: {'pass' if ok else 'FAIL, worse than known'}")
        worse += 0 if ok else 1
    # The IRC corners have M of at most 8, so they run on both builds
    failures += irc_corners()
    if wide:
        import irc16
        failures += irc_corners(irc16.corner_prbs(), irc16.IRC_RX16_CORNER_SEED, "corners IRC RX16")
    failures += interp_corners(wide)
    return 1 if failures or worse else 0


if __name__ == "__main__":
    sys.exit(main())
