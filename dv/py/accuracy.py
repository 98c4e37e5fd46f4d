#!/usr/bin/env python3
"""Model accuracy against floating point."""

import argparse
import os
import sys
import time

import numpy as np
from py3gpp import nrSymbolDemodulate

import irc16
import oyx_model
import reference

SHAPES = [(4, 4), (8, 8), (4, 4), (8, 8), (2, 2), (3, 3), (8, 4), (4, 2), (1, 1), (2, 1), (5, 3), (7, 7)]

# Channel set of the 16-antenna build, ten of every sixteen channels at 16 x 8, 16 x 4 or 12 x 6
RX16_SEED = 2416
RX16_SHAPES = [(16, 8), (16, 4), (12, 6), (16, 8), (9, 1), (16, 4), (12, 6), (10, 5), (16, 8), (11, 8),
               (16, 4), (13, 3), (12, 6), (14, 7), (16, 8), (15, 2)]
CORRELATIONS = [(0.0, 0.0), (0.5, 0.5), (0.9, 0.9), (0.9, 0.5)]
QMS = [2, 4, 6, 8]
RE_PER_CHANNEL = 24
RE_PER_PRB = 12
MAX_PRBS = 273

# Words 16 to 19 of the interface specification's example, DMRS at slot symbols 2 and 11
INTERFACE_WEIGHT_WORDS = [0x1C0E0000, 0x5547392B, 0x80807264, 0]

SINR_BANDS = [(-np.inf, -10.0), (-10.0, 0.0), (0.0, 30.0), (30.0, np.inf)]
ZERO_BANDS = [(-np.inf, 0.0), (0.0, 10.0), (10.0, 20.0), (20.0, 30.0), (30.0, np.inf)]

# One LLR unit is 1/4 of the natural-log ratio
LLR_UNITS = 4.0

TARGET_ERROR_DB = -40.0
TARGET_SIGN_AGREEMENT = 0.999
TARGET_SINR_DB = 0.5

# Zero LLRs of figure (d) that the known-issues list accepts, all caused by
# the 8 fraction bits of x at high SINR; more than these fails the run. The
# 16-antenna set has its own count and its own line in the list.
KNOWN_ZERO_LLRS = {8: 3, 16: 8}
KNOWN_ZERO_NAMES = {8: "accuracy", 16: "accuracy_rx16"}
X_LSB = 1.0 / 256.0
KNOWN_ISSUES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "known_issues.txt")


def channel_list(count, seed, spread_count, shapes=SHAPES):
    for index in range(count + spread_count):
        rng = np.random.default_rng([seed, index])
        m, n = shapes[index % len(shapes)]
        rho_rx, rho_tx = CORRELATIONS[(index // len(shapes)) % len(CORRELATIONS)]
        qm = int(rng.choice(QMS))
        spread = 20.0 if index >= count else 0.0
        snr_db = rng.uniform(0.0, 30.0)
        yield index, reference.make_task(
            rng, m, n, qm, snr_db, RE_PER_CHANNEL, rho_rx, rho_tx, spread
        )


def band_name(band):
    low = "" if np.isinf(band[0]) else f"{band[0]:.0f}"
    high = "" if np.isinf(band[1]) else f"{band[1]:.0f}"
    if not low:
        return f"below {high} dB"
    if not high:
        return f"{low} dB and above"
    return f"{low} to {high} dB"


def check_constellations():
    """Model demapper decisions on every point of every py3gpp constellation."""
    wrong = 0
    for qm in QMS:
        bits, points = reference.constellation(qm)
        h = np.array([[4096.0 + 0j]])
        y = np.rint(points * 4096.0)[:, None]
        out = oyx_model.run_task(h, 1, qm, y)
        llr = out["llr"][:, 0, :]
        wrong += int(np.sum((llr > 0) != (bits == 0)) + np.sum(llr == 0))
    return wrong


def check_py3gpp_soft(task, x_ref, llr_ref):
    """Signs of py3gpp soft demodulation against the float max-log reference.

    py3gpp nrSymbolDemodulate gives soft values for QPSK and 16QAM only, so the
    other orders are not cross-checked here.
    """
    qm = task["qm"]
    if qm not in (2, 4):
        return 0, 0
    symbols = x_ref.reshape(-1)
    soft = nrSymbolDemodulate(symbols, reference.MOD_NAMES[qm], 1.0, "soft").reshape(-1, qm)
    ref = llr_ref.reshape(-1, qm)
    used = np.abs(ref) > 1
    misses = int(np.sum((np.sign(soft) != np.sign(ref)) & used))
    return misses, int(np.sum(used))


def zero_llr_margin(x_ref, x_model, sinr_ref, qm, pos):
    """Float LLR step per LSB of x, model x error in LSBs, and the float LLR at the model's x.

    The step and the error are taken along the axis of x on which the bit
    depends, and LLRs are in output units.
    """
    re, layer, bit = pos

    def float_llr(x):
        return reference.maxlog_llr(np.array([[x]]), sinr_ref[layer], qm)[0, 0, bit] * LLR_UNITS

    x = x_ref[re, layer]
    steps = [abs(float_llr(x + axis * X_LSB) - float_llr(x)) for axis in (1.0, 1.0j)]
    axis = 1.0 if steps[0] >= steps[1] else 1.0j
    error = ((x_model[re, layer] - x) / axis).real / X_LSB
    return max(steps), error, abs(float_llr(x_model[re, layer]))


def mmse_part(args):
    # Figure (a) is taken over the Rayleigh and correlated channels alone. The
    # extra channels with a 20 dB layer power spread feed (b) and (c) and get
    # their own symbol-error figure, which is printed but is not the target.
    shapes = RX16_SHAPES if args.max_m == 16 else SHAPES
    if args.max_m == 16:
        print("accuracy: 16-antenna build, channel set with M from 9 to 16")
    print(f"accuracy: {args.channels} channels plus {args.spread_channels} with a 20 dB layer "
          f"power spread, seed {args.seed}, {RE_PER_CHANNEL} REs each")
    misses = []

    wrong = check_constellations()
    print(f"constellation decisions against py3gpp nrSymbolModulate: {wrong} wrong bits (target 0)")
    if wrong:
        misses.append("constellation bit order")

    sq_err = []
    channel_err = []
    sign_total = 0
    sign_agree = 0
    sign_misses = []
    sinr_err = []
    soft_misses = 0
    soft_used = 0
    clipped = 0
    floored = 0
    singular = 0
    by_shape = {}
    by_spread = {}
    by_sinr = {band: [] for band in SINR_BANDS}
    # Zero LLRs whose float value rounds to nonzero: [qm][band] -> counts
    zeros = {qm: {band: {"ge1": 0, "bits_ge1": 0, "half": 0, "bits_half": 0}
                  for band in ZERO_BANDS} for qm in QMS}
    zero_misses = []
    worst_float = 0.0
    saturated_x = 0

    for index, task in channel_list(args.channels, args.seed, args.spread_channels, shapes):
        h = task["h"]
        out = oyx_model.run_task(h, task["s2"], task["qm"], task["y"])
        w, mse_ref, sinr_ref = reference.mmse(h, float(task["s2"]))
        x_ref = task["y"] @ w.T
        w_qr, _ = reference.sqrt_mmse(h, float(task["s2"]))
        worst_float = max(worst_float, float(np.max(np.abs(w_qr - w)) / np.max(np.abs(w))))
        x_model = out["x"] / 256.0
        clipped += task["clipped"]
        floored += out["floored"]
        singular += out["singular"]

        # Equalized symbols
        err = np.abs(x_model - x_ref) ** 2
        if task["spread_db"] == 0.0:
            sq_err.append(err.reshape(-1))
        channel_err.append((float(np.mean(err)), index, task))
        by_shape.setdefault((task["m"], task["n"]), []).append(err.reshape(-1))
        by_spread.setdefault(task["spread_db"], []).append(err.reshape(-1))
        saturated_x += int(np.sum(np.abs(out["x"].real) >= 32767) + np.sum(np.abs(out["x"].imag) >= 32767))
        with np.errstate(divide="ignore", invalid="ignore"):
            layer_db = 10 * np.log10(sinr_ref)
        for band in SINR_BANDS:
            chosen = (layer_db >= band[0]) & (layer_db < band[1])
            by_sinr[band].append(err[:, chosen].reshape(-1))

        # LLR signs
        llr_ref = reference.maxlog_llr(x_ref, sinr_ref, task["qm"])
        llr_model = out["llr"].astype(float)
        used = np.abs(llr_ref) > 1
        agree = (np.sign(llr_model) == np.sign(llr_ref)) & used
        sign_total += int(np.sum(used))
        sign_agree += int(np.sum(agree))
        for pos in zip(*np.nonzero(used & ~agree)):
            sign_misses.append((abs(llr_ref[pos]), index, pos, llr_ref[pos], llr_model[pos]))

        # Zero outputs against the float LLR in output units, before the clamp
        size = np.abs(llr_ref) * LLR_UNITS
        zero = llr_model == 0
        for pos in zip(*np.nonzero(zero & (size >= 1.0))):
            zero_misses.append((size[pos], index, pos, layer_db[pos[1]], task["qm"],
                                zero_llr_margin(x_ref, x_model, sinr_ref, task["qm"], pos)))
        for band in ZERO_BANDS:
            chosen = ((layer_db >= band[0]) & (layer_db < band[1]))[None, :, None]
            ge1 = chosen & (size >= 1.0)
            half = chosen & (size >= 0.5) & (size < 1.0)
            entry = zeros[task["qm"]][band]
            entry["ge1"] += int(np.sum(zero & ge1))
            entry["bits_ge1"] += int(np.sum(ge1))
            entry["half"] += int(np.sum(zero & half))
            entry["bits_half"] += int(np.sum(half))
        miss, count = check_py3gpp_soft(task, x_ref, llr_ref)
        soft_misses += miss
        soft_used += count

        # Reported SINR
        for k in range(task["n"]):
            sinr_db = 10 * np.log10(sinr_ref[k]) if sinr_ref[k] > 0 else -np.inf
            if 0.0 <= sinr_db <= 30.0:
                report = out["report"][k] / 16.0
                got_db = 10 * np.log10(report) if report > 0 else -np.inf
                sinr_err.append((abs(got_db - sinr_db), index, k, sinr_db, got_db))

        if (index + 1) % 250 == 0:
            print(f"  {index + 1} channels done")

    print(f"float references: SciPy QR square-root filter against NumPy solve, worst relative "
          f"difference {worst_float:.2e} (target 1e-9)")
    if worst_float > 1e-9:
        misses.append("float references disagree")
    print(f"clipped 16-bit parts: {clipped}, floored tasks: {floored}, singular tasks: {singular}")

    # Figure (a)
    mean_err_db = 10 * np.log10(np.mean(np.concatenate(sq_err)))
    ok_a = mean_err_db <= TARGET_ERROR_DB
    print(f"(a) mean equalized-symbol error {mean_err_db:.1f} dB of Es over {len(sq_err)} channels, "
          f"target <= {TARGET_ERROR_DB} dB: "
          f"{'pass' if ok_a else 'MISS'}")
    for shape in sorted(by_shape):
        shape_db = 10 * np.log10(np.mean(np.concatenate(by_shape[shape])))
        print(f"    {shape[0]}x{shape[1]}: {shape_db:.1f} dB over {len(by_shape[shape])} channels")
    for spread in sorted(by_spread):
        spread_db = 10 * np.log10(np.mean(np.concatenate(by_spread[spread])))
        print(f"    layer power spread {spread:.0f} dB: {spread_db:.1f} dB over {len(by_spread[spread])} channels")
    for band in SINR_BANDS:
        values = np.concatenate(by_sinr[band])
        if values.size:
            band_db = 10 * np.log10(np.mean(values))
            print(f"    layers with float SINR {band[0]} to {band[1]} dB: {band_db:.1f} dB over {values.size} symbols")
    print(f"    saturated parts of x: {saturated_x}")
    print("    worst channels:")
    for err, index, task in sorted(channel_err, key=lambda item: -item[0])[:5]:
        print(f"    channel {index}: {10 * np.log10(err):.1f} dB, {task['m']}x{task['n']} qm {task['qm']} "
              f"snr {task['snr_db']:.1f} dB rho {task['rho']} spread {task['spread_db']:.0f} dB")
    if not ok_a:
        misses.append("(a) symbol error")

    # Figure (b)
    rate = sign_agree / max(sign_total, 1)
    ok_b = rate >= TARGET_SIGN_AGREEMENT and sign_total > 0
    print(f"(b) LLR sign agreement {100 * rate:.4f}% of {sign_total} bits with |LLR| > 1, "
          f"target >= {100 * TARGET_SIGN_AGREEMENT:.1f}%: {'pass' if ok_b else 'MISS'}")
    print(f"    {sign_total - sign_agree} disagreements; largest float LLRs among them:")
    for magnitude, index, pos, ref, got in sorted(sign_misses, key=lambda item: -item[0])[:5]:
        print(f"    channel {index} RE {pos[0]} layer {pos[1]} bit {pos[2]}: float {ref:.2f}, model {got:.0f}")
    if not ok_b:
        misses.append("(b) LLR signs")
    print(f"    py3gpp nrSymbolDemodulate soft signs against the float max-log: "
          f"{soft_misses} of {soft_used} QPSK and 16QAM bits differ (target 0)")
    if soft_misses or not soft_used:
        misses.append("py3gpp soft demodulation")

    # Figure (c)
    worst = max((item[0] for item in sinr_err), default=np.inf)
    ok_c = worst <= TARGET_SINR_DB
    print(f"(c) reported SINR worst error {worst:.3f} dB over {len(sinr_err)} layers with true SINR "
          f"0 to 30 dB, target <= {TARGET_SINR_DB} dB: {'pass' if ok_c else 'MISS'}")
    for err, index, k, ref_db, got_db in sorted(sinr_err, key=lambda item: -item[0])[:5]:
        print(f"    channel {index} layer {k}: float {ref_db:.2f} dB, reported {got_db:.2f} dB")
    if not ok_c:
        misses.append("(c) SINR")

    # Zero LLRs
    lost = sum(zeros[qm][band]["ge1"] for qm in QMS for band in ZERO_BANDS)
    print(f"(d) LLRs output as zero whose float LLR is at least 1 unit: {lost}, target 0: "
          f"{'pass' if lost == 0 else 'MISS'}")
    print("    zero outputs / bits, by float layer SINR; float |LLR| >= 1 unit, then 0.5 to 1 "
          "unit (information)")
    header = "".join(f"{band_name(band):>22}" for band in ZERO_BANDS)
    print(f"    {'':<8}{header}")
    for qm in QMS:
        ge1 = "".join(f"{zeros[qm][band]['ge1']:>10} / {zeros[qm][band]['bits_ge1']:<9}"
                      for band in ZERO_BANDS)
        half = "".join(f"{zeros[qm][band]['half']:>10} / {zeros[qm][band]['bits_half']:<9}"
                       for band in ZERO_BANDS)
        print(f"    {reference.MOD_NAMES[qm]:<8}{ge1}   >= 1")
        print(f"    {'':<8}{half}   0.5 to 1")
    # A zero follows from the 8 fraction bits of x when the model's x is within
    # an LSB of the float x and the float LLR at the model's x is below 1 unit
    print("    each zero LLR with the float LLR step per LSB of x and the model x error along the "
          "bit's axis, and the float |LLR| at the model's x")
    beyond_lsb = 0
    for shown, (size, index, pos, sinr_db, qm, margin) in enumerate(
            sorted(zero_misses, key=lambda item: -item[0])):
        step, error, at_model = margin
        beyond_lsb += 0 if abs(error) <= 1.0 and at_model < 1.0 else 1
        if shown >= 10:
            continue
        print(f"    channel {index} RE {pos[0]} layer {pos[1]} bit {pos[2]}: {reference.MOD_NAMES[qm]}, "
              f"float SINR {sinr_db:.1f} dB, float |LLR| {size:.2f} units, model 0; "
              f"{step:.2f} units per LSB, model x off by {error:+.2f} LSB, float |LLR| at the "
              f"model's x {at_model:.2f} units")
    if zero_misses:
        print(f"    zero LLRs not explained by an x error within one LSB: {beyond_lsb}")
    known_zero = False
    if lost:
        listed = False
        name = KNOWN_ZERO_NAMES[args.max_m]
        if os.path.exists(KNOWN_ISSUES):
            with open(KNOWN_ISSUES) as handle:
                listed = any(line.split()[:1] == [name] for line in handle)
        if listed and lost <= KNOWN_ZERO_LLRS[args.max_m] and beyond_lsb == 0:
            known_zero = True
        else:
            misses.append("(d) zero LLRs")

    return misses, known_zero, lost


def irc_part(args, prbs=None, label="accuracy IRC", seed=None):
    """IRC channels against the float IRC filter on the same quantized R.

    prbs and seed replace the 8-antenna interference set, for the 16-antenna build.
    """
    if prbs is None:
        seed = args.irc_seed
        prbs = reference.interference_set(args.irc_channels, RE_PER_CHANNEL, seed)
    print(f"\n{label}: {args.irc_channels} PRBs of the interference channel set, seed "
          f"{seed}, {RE_PER_CHANNEL} REs per task")
    start = time.monotonic()
    misses = []
    sq_err = []
    channel_err = []
    groups = {}
    by_sinr = {band: [] for band in SINR_BANDS}
    sign_total = 0
    sign_agree = 0
    sign_misses = []
    sinr_err = []
    zero_lost = 0
    worst_float = 0.0
    clipped = 0
    cov_clipped = 0
    modes = {}
    irc_floored = 0
    floored = 0
    singular = 0
    saturated_x = 0
    tasks = 0
    shifts = []

    def group(name, err):
        groups.setdefault(name, []).append(err.reshape(-1))

    for index, prb in prbs:
        m, n, qm = prb["m"], prb["n"], prb["qm"]
        out = oyx_model.run_irc_prb(prb["r"], prb["h"], qm, prb["y"])
        r = reference.cov_full(prb["r"], m)
        clipped += prb["clipped"]
        cov_clipped += prb["cov_clipped"]
        modes[out["mode"]] = modes.get(out["mode"], 0) + 1
        irc_floored += out["irc_floored"]
        prb_err = []
        for t in range(prb["occasions"]):
            h, y = prb["h"][t], prb["y"][t]
            g, mse_ref, sinr_ref = reference.irc(h, r)
            x_ref = y @ g.T
            g_qr, _ = reference.sqrt_irc(h, r)
            worst_float = max(worst_float, float(np.max(np.abs(g_qr - g)) / np.max(np.abs(g))))
            x_model = out["x"][t] / 256.0
            floored += out["floored"][t]
            singular += out["singular"][t]
            tasks += 1
            shifts.append(out["k"][t])

            # Equalized symbols
            err = np.abs(x_model - x_ref) ** 2
            sq_err.append(err.reshape(-1))
            prb_err.append(err.reshape(-1))
            group(f"M = {m}", err)
            group("R exact" if not prb["estimated"] else f"R from {reference.RESIDUAL_SAMPLES} samples", err)
            group(f"{prb['streams']} interfering streams", err)
            group("two occasions with a norm step" if prb["step_db"] else
                  f"{prb['occasions']} occasion{'s' if prb['occasions'] == 2 else ''}, no step", err)
            saturated_x += int(np.sum(np.abs(out["x"][t].real) >= 32767)
                               + np.sum(np.abs(out["x"][t].imag) >= 32767))
            with np.errstate(divide="ignore", invalid="ignore"):
                layer_db = 10 * np.log10(sinr_ref)
            for band in SINR_BANDS:
                chosen = (layer_db >= band[0]) & (layer_db < band[1])
                by_sinr[band].append(err[:, chosen].reshape(-1))

            # LLR signs
            llr_ref = reference.maxlog_llr(x_ref, sinr_ref, qm)
            llr_model = out["llr"][t].astype(float)
            used = np.abs(llr_ref) > 1
            agree = (np.sign(llr_model) == np.sign(llr_ref)) & used
            sign_total += int(np.sum(used))
            sign_agree += int(np.sum(agree))
            for pos in zip(*np.nonzero(used & ~agree)):
                sign_misses.append((abs(llr_ref[pos]), index, t, pos, llr_ref[pos], llr_model[pos]))
            zero_lost += int(np.sum((llr_model == 0) & (np.abs(llr_ref) * LLR_UNITS >= 1.0)))

            # Reported SINR
            for k in range(n):
                sinr_db = 10 * np.log10(sinr_ref[k]) if sinr_ref[k] > 0 else -np.inf
                if 0.0 <= sinr_db <= 30.0:
                    report = out["report"][t][k] / 16.0
                    got_db = 10 * np.log10(report) if report > 0 else -np.inf
                    sinr_err.append((abs(got_db - sinr_db), index, t, k, sinr_db, got_db))
        channel_err.append((float(np.mean(np.concatenate(prb_err))), index, prb, out))

        if (index + 1) % 500 == 0:
            print(f"  {index + 1} PRBs done")

    print(f"float references: SciPy Cholesky and QR filter against NumPy solve, worst relative "
          f"difference {worst_float:.2e} (target 1e-9)")
    if worst_float > 1e-9:
        misses.append("IRC float references disagree")
    print(f"PRB modes: " + ", ".join(f"{name} {modes.get(name, 0)}"
                                     for name in oyx_model.WHT_MODES.values())
          + f", floored pivots in {irc_floored} PRBs")
    print(f"{tasks} tasks: floored {floored}, singular {singular}, task shift k_t {min(shifts)} to "
          f"{max(shifts)}; clipped 16-bit parts {clipped}, clipped covariance parts {cov_clipped}")

    # Figure (a)
    mean_err_db = 10 * np.log10(np.mean(np.concatenate(sq_err)))
    ok_a = mean_err_db <= TARGET_ERROR_DB
    print(f"(a) IRC mean equalized-symbol error {mean_err_db:.1f} dB of Es over {tasks} tasks, "
          f"target <= {TARGET_ERROR_DB} dB: {'pass' if ok_a else 'MISS'}")
    for name in sorted(groups):
        values = np.concatenate(groups[name])
        print(f"    {name}: {10 * np.log10(np.mean(values)):.1f} dB over {len(groups[name])} tasks")
    for band in SINR_BANDS:
        values = np.concatenate(by_sinr[band])
        if values.size:
            print(f"    layers with float SINR {band[0]} to {band[1]} dB: "
                  f"{10 * np.log10(np.mean(values)):.1f} dB over {values.size} symbols")
    print(f"    saturated parts of x: {saturated_x}")
    print("    worst PRBs:")
    for err, index, prb, out in sorted(channel_err, key=lambda item: -item[0])[:5]:
        print(f"    PRB {index}: {10 * np.log10(err):.1f} dB, {prb['m']}x{prb['n']} qm {prb['qm']} "
              f"snr {prb['snr_db']:.1f} dB, {prb['streams']} streams at "
              f"{', '.join(f'{value:.0f}' for value in prb['inr_db'])} dB, "
              f"{'estimated' if prb['estimated'] else 'exact'} R, step {prb['step_db']:.0f} dB, "
              f"{out['mode']} e {out['e']} k_t {out['k']}")
    if not ok_a:
        misses.append("IRC (a) symbol error")

    # Figure (b)
    rate = sign_agree / max(sign_total, 1)
    ok_b = rate >= TARGET_SIGN_AGREEMENT and sign_total > 0
    print(f"(b) IRC LLR sign agreement {100 * rate:.4f}% of {sign_total} bits with |LLR| > 1, "
          f"target >= {100 * TARGET_SIGN_AGREEMENT:.1f}%: {'pass' if ok_b else 'MISS'}")
    print(f"    {sign_total - sign_agree} disagreements; largest float LLRs among them:")
    for magnitude, index, t, pos, ref, got in sorted(sign_misses, key=lambda item: -item[0])[:5]:
        print(f"    PRB {index} task {t} RE {pos[0]} layer {pos[1]} bit {pos[2]}: float {ref:.2f}, "
              f"model {got:.0f}")
    print(f"    LLRs output as zero whose float LLR is at least 1 unit: {zero_lost} (information)")
    if not ok_b:
        misses.append("IRC (b) LLR signs")

    # Figure (c)
    worst = max((item[0] for item in sinr_err), default=np.inf)
    ok_c = worst <= TARGET_SINR_DB
    print(f"(c) IRC reported SINR worst error {worst:.3f} dB over {len(sinr_err)} layers with true "
          f"SINR 0 to 30 dB, target <= {TARGET_SINR_DB} dB: {'pass' if ok_c else 'MISS'}")
    for err, index, t, k, ref_db, got_db in sorted(sinr_err, key=lambda item: -item[0])[:5]:
        print(f"    PRB {index} task {t} layer {k}: float {ref_db:.2f} dB, reported {got_db:.2f} dB")
    if not ok_c:
        misses.append("IRC (c) SINR")

    print(f"accuracy IRC: {time.monotonic() - start:.1f} s")
    return misses


def interp_split(prb, split):
    """Model detection with the filter of one occasion per symbol, as a SPLIT job gives it."""
    m, n, qm = prb["m"], prb["n"], prb["qm"]
    y = prb["y"]
    parts = [y[:split].reshape(-1, m), y[split:].reshape(-1, m)]
    x = []
    for t in range(2):
        if not parts[t].size:
            continue
        if prb["r"] is None:
            out = oyx_model.run_task(prb["h"][t], prb["s2"], qm, parts[t])
            x.append(out["x"])
        else:
            out = oyx_model.run_irc_prb(prb["r"], [prb["h"][t]], qm, [parts[t]])
            x.append(out["x"][0])
    return np.concatenate(x).reshape(y.shape[0], y.shape[1], n)


def _align(value):
    return (value + 31) // 32 * 32


def _parts(values):
    """Interleaved 16-bit real and imaginary parts of complex integer values."""
    values = np.asarray(values).reshape(-1)
    return np.stack([values.real, values.imag], axis=-1).astype(np.int16).reshape(-1)


def interp_job(prbs, weights, split, tag, max_m=8):
    """Run PRBs of one shape, order and detector as one INTERP job of 20 descriptor words.

    Each PRB's REs fill REs 0 and up of its 12, and the rest stay zero.
    Returns the number of LLR bytes, SINR reports and dead masks that differ
    from the PRB results, and whether the record is as expected.
    """
    m, n, qm = prbs[0]["m"], prbs[0]["n"], prbs[0]["qm"]
    irc = prbs[0]["r"] is not None
    count = len(prbs)
    symbols, num_re = prbs[0]["y"].shape[:2]
    pitch = 1 << (m - 1).bit_length()

    # Lay out H, noise or covariance, IQ, LLRs and SINR reports
    occ_stride = _align(4 * m * n)
    h_stride = 2 * occ_stride
    noise_stride = _align(8 * m * (m + 1) // 2) if irc else 4
    iq_prb = _align(4 * RE_PER_PRB * pitch)
    llr_prb = RE_PER_PRB * n * qm
    noise_base = _align(count * h_stride)
    iq_base = _align(noise_base + count * noise_stride)
    llr_base = _align(iq_base + symbols * count * iq_prb)
    sinr_base = _align(llr_base + symbols * count * llr_prb)
    memory = np.zeros(sinr_base + 32 * count, dtype=np.uint8)

    # Fill the inputs
    for p, prb in enumerate(prbs):
        for t in range(2):
            start = p * h_stride + t * occ_stride
            memory[start:start + 4 * m * n].view(np.int16)[:] = _parts(prb["h"][t])
        start = noise_base + p * noise_stride
        if irc:
            lower = prb["r"]
            parts = np.empty((lower.size, 2), dtype=np.int32)
            parts[:, 0] = lower.real
            parts[:, 1] = lower.imag
            memory[start:start + 8 * lower.size].view(np.int32)[:] = parts.reshape(-1)
        else:
            memory[start:start + 4].view(np.uint32)[0] = prb["s2"]
        samples = np.zeros((symbols, num_re, pitch), dtype=complex)
        samples[..., :m] = prb["y"]
        for sym in range(symbols):
            start = iq_base + (sym * count + p) * iq_prb
            memory[start:start + 4 * num_re * pitch].view(np.int16)[:] = _parts(samples[sym])

    # Build the descriptor
    desc = np.zeros(20, dtype=np.uint32)
    desc[0] = tag
    desc[1] = (m & 0xF) | (n << 4) | (qm << 8) | (symbols << 12) | (1 << 16) | (int(irc) << 17) | (1 << 18) | (split << 20)
    desc[2] = count << 16
    desc[3:16] = [0, h_stride, occ_stride, noise_base, noise_stride, iq_base, count * iq_prb, iq_prb,
                  llr_base, count * llr_prb, llr_prb, sinr_base, 32]
    desc[16:20] = reference.weight_words(weights)
    record, outside, dead = oyx_model.run_job_traced(desc, memory, 0, max_m)
    record_ok = (outside == 0 and record[0] == tag and record[2] == count * RE_PER_PRB * symbols
                 and len(dead) == count)

    # Compare with the PRB results
    differ = 0
    for p, prb in enumerate(prbs):
        out = prb["out"]
        for sym in range(symbols):
            start = llr_base + (sym * count + p) * llr_prb
            got = memory[start:start + num_re * n * qm].view(np.int8).reshape(num_re, n, qm)
            differ += int(np.sum(got != out["llr"][sym]))
        for t in range(2):
            start = sinr_base + 32 * p + 16 * t
            differ += int(np.sum(memory[start:start + 2 * n].view("<u2") != out["report"][t]))
            if p < len(dead):
                mask = (int(dead[p][t]) >> np.arange(n)) & 1
                differ += int(np.sum(mask.astype(bool) != out["dead"][t]))
    return differ, record_ok


def interp_part(args):
    """Filter interpolation on channels that change within the slot, against the float mix."""
    weights = reference.interp_weights()
    split = reference.nearest_split(weights)
    split_weights = np.where(np.arange(len(weights)) < split, 0, reference.WEIGHT_ONE)
    words = reference.weight_words(weights)
    shapes = reference.INTERP_RX16_SHAPES if args.max_m == 16 else reference.INTERP_SHAPES
    irc_share = 0.0 if args.max_m == 16 else 0.25
    print(f"\naccuracy INTERP: {args.interp_channels} PRBs of the Doppler channel set, seed "
          f"{args.interp_seed}, {reference.RE_PER_SYMBOL} REs in each of {len(weights)} data symbols")
    if args.max_m == 16:
        print("accuracy INTERP: 16-antenna build, shapes with M from 9 to 16, MMSE only")
    print(f"DMRS at slot symbols {reference.DMRS_SYMBOLS[0]} and {reference.DMRS_SYMBOLS[1]}, weights "
          f"{' '.join(str(value) for value in weights)} (words 16 to 19 "
          f"{' '.join(f'0x{word:08X}' for word in words)}), nearest occasion SPLIT {split}")
    print(f"Doppler {', '.join(f'{value:.0f}' for value in reference.DOPPLER_HZ)} Hz, "
          f"{reference.SINUSOIDS} sinusoids per tap, symbol {1e6 * reference.SLOT_SECONDS / reference.SLOT_SYMBOLS:.1f} us, "
          f"H exact or estimated from {reference.ESTIMATE_RES} REs")
    start = time.monotonic()
    misses = []
    inner = (weights > 0) & (weights < reference.WEIGHT_ONE)
    if words != INTERFACE_WEIGHT_WORDS:
        print("weight words differ from the example of the interface specification: MISS")
        misses.append("INTERP weight words")

    sq_err = []
    groups = {}
    channel_err = []
    sign_total = 0
    sign_agree = 0
    sign_misses = []
    zero_lost = 0
    rule_zeroed = 0
    one_sided = 0
    dead_layers = 0
    rule_mismatch = 0
    split_mismatch = 0
    static_differ = []
    static_count = 0
    clipped = 0
    cov_clipped = 0
    saturated_x = 0
    modes = {}
    # Errors against the sent symbols at 20 to 30 dB and PRB wins, by Doppler and kind of H
    sent = {}
    jobs = {}

    def group(name, err):
        groups.setdefault(name, []).append(err.reshape(-1))

    for index, prb in reference.doppler_set(args.interp_channels, args.interp_seed, irc_share, shapes):
        m, n, qm = prb["m"], prb["n"], prb["qm"]
        out = oyx_model.run_interp_prb(prb["h"], qm, weights, prb["y"], prb["s2"], prb["r"])
        x_ref, sinr_mix, zeroed, _, _ = reference.interp_reference(prb, weights, out["dead"])
        x_model = out["x"] / 256.0
        clipped += prb["clipped"]
        cov_clipped += prb["cov_clipped"]
        kind = "MMSE" if prb["r"] is None else "IRC"
        if out["mode"] is not None:
            modes[out["mode"]] = modes.get(out["mode"], 0) + 1
        h_kind = "estimated H" if prb["estimated"] else "exact H"

        # Compare the equalized symbols
        err = np.abs(x_model - x_ref) ** 2
        sq_err.append(err.reshape(-1))
        channel_err.append((float(np.mean(err)), index, prb))
        group(f"{prb['doppler_hz']:.0f} Hz", err)
        group(h_kind, err)
        group(kind, err)
        group(f"M = {m}", err)
        saturated_x += int(np.sum(np.abs(out["x"].real) >= 32767) + np.sum(np.abs(out["x"].imag) >= 32767))

        # Compare LLR signs on the mixed float weight
        llr_ref = reference.maxlog_llr(x_ref, sinr_mix[:, None, :], qm)
        llr_model = out["llr"].astype(float)
        used = np.abs(llr_ref) > 1
        agree = (np.sign(llr_model) == np.sign(llr_ref)) & used
        sign_total += int(np.sum(used))
        sign_agree += int(np.sum(agree))
        for pos in zip(*np.nonzero(used & ~agree)):
            sign_misses.append((abs(llr_ref[pos]), index, pos, llr_ref[pos], llr_model[pos]))
        zero_lost += int(np.sum((llr_model == 0) & (np.abs(llr_ref) * LLR_UNITS >= 1.0)))

        # Count the dead-layer rule where the mix applies it
        dead = out["dead"]
        dead_layers += int(np.sum(dead))
        rule_zeroed += int(np.sum(zeroed[inner]))
        one_sided += int(np.sum(zeroed[inner] & (dead[0] != dead[1])[None, :]))
        rule_mismatch += int(np.sum(zeroed != out["mixed_dead"]))
        rule_mismatch += int(np.sum(out["x"][np.broadcast_to(zeroed[:, None, :], out["x"].shape)] != 0))

        # Compare weights of 0 and 128 with SPLIT
        x_split = interp_split(prb, split)
        step = oyx_model.run_interp_prb(prb["h"], qm, split_weights, prb["y"], prb["s2"], prb["r"])
        split_mismatch += int(np.any(step["x"] != x_split))
        if prb["doppler_hz"] == 0.0 and not prb["estimated"]:
            static_count += 1
            if np.any(out["x"] != x_split):
                static_differ.append(index)

        # Measure the error against the sent symbols
        if 20.0 <= prb["snr_db"] <= 30.0:
            x_float_split, _, _, _, _ = reference.interp_reference(prb, split_weights, dead)
            entry = sent.setdefault(prb["doppler_hz"], {}).setdefault(h_kind, [[], [], [], [], []])
            for slot, values in enumerate((x_model, x_split / 256.0, x_ref, x_float_split)):
                entry[slot].append((np.abs(values - prb["points"]) ** 2).reshape(-1))
            entry[4].append(float(np.mean(entry[0][-1])) < float(np.mean(entry[1][-1])))

        # Keep the PRB for its job
        key = (m, n, qm, kind)
        prb["out"] = out
        jobs.setdefault(key, []).append(prb)

        if (index + 1) % 500 == 0:
            print(f"  {index + 1} PRBs done")

    # Run the same PRBs as INTERP jobs of 20 descriptor words
    job_differ = 0
    job_records = 0
    job_prbs = 0
    for tag, key in enumerate(sorted(jobs)):
        for first in range(0, len(jobs[key]), MAX_PRBS):
            batch = jobs[key][first:first + MAX_PRBS]
            differ, record_ok = interp_job(batch, weights, split, tag, args.max_m)
            job_differ += differ
            job_records += 0 if record_ok else 1
            job_prbs += len(batch)
    print(f"INTERP jobs of 20 descriptor words on the same {job_prbs} PRBs: LLR bytes, SINR reports and "
          f"dead flags that differ from the PRB results {job_differ}, records not as expected "
          f"{job_records} (target 0 and 0)")
    if job_differ or job_records or job_prbs != args.interp_channels:
        misses.append("INTERP jobs against the PRB results")

    kinds = ", ".join(f"{name} {len(groups.get(name, []))}" for name in ("MMSE", "IRC"))
    print(f"{kinds} PRBs; IRC modes " + ", ".join(f"{name} {count}" for name, count in sorted(modes.items()))
          + f"; clipped 16-bit parts {clipped}, clipped covariance parts {cov_clipped}")

    # Report dead layers
    print(f"dead layers in the tasks: {dead_layers}; layer-symbols zeroed by the dead-layer rule of the "
          f"mix: {rule_zeroed}, of which {one_sided} live in one occasion")
    print(f"    layer-symbols where the model and the reference apply the rule differently: "
          f"{rule_mismatch} (target 0)")
    if rule_mismatch:
        misses.append("INTERP dead-layer rule")

    # Figure (a)
    mean_err_db = 10 * np.log10(np.mean(np.concatenate(sq_err)))
    ok_a = mean_err_db <= TARGET_ERROR_DB
    print(f"(a) INTERP mean equalized-symbol error {mean_err_db:.1f} dB of Es over {len(sq_err)} PRBs, "
          f"target <= {TARGET_ERROR_DB} dB: {'pass' if ok_a else 'MISS'}")
    for name in sorted(groups):
        values = np.concatenate(groups[name])
        print(f"    {name}: {10 * np.log10(np.mean(values)):.1f} dB over {len(groups[name])} PRBs")
    print(f"    saturated parts of x: {saturated_x}")
    print("    worst PRBs:")
    for err, index, prb in sorted(channel_err, key=lambda item: -item[0])[:5]:
        print(f"    PRB {index}: {10 * np.log10(err):.1f} dB, {prb['m']}x{prb['n']} qm {prb['qm']} "
              f"snr {prb['snr_db']:.1f} dB {prb['doppler_hz']:.0f} Hz rho {prb['rho']} "
              f"{'estimated' if prb['estimated'] else 'exact'} H"
              + (f", {prb['streams']} interferers" if prb["streams"] else ""))
    if not ok_a:
        misses.append("INTERP (a) symbol error")

    # Figure (b)
    rate = sign_agree / max(sign_total, 1)
    ok_b = rate >= TARGET_SIGN_AGREEMENT and sign_total > 0
    print(f"(b) INTERP LLR sign agreement {100 * rate:.4f}% of {sign_total} bits with |LLR| > 1, "
          f"target >= {100 * TARGET_SIGN_AGREEMENT:.1f}%: {'pass' if ok_b else 'MISS'}")
    print(f"    {sign_total - sign_agree} disagreements; largest float LLRs among them:")
    for magnitude, index, pos, ref, got in sorted(sign_misses, key=lambda item: -item[0])[:5]:
        print(f"    PRB {index} symbol {pos[0]} RE {pos[1]} layer {pos[2]} bit {pos[3]}: float {ref:.2f}, "
              f"model {got:.0f}")
    print(f"    LLRs output as zero whose float LLR is at least 1 unit: {zero_lost} (information)")
    if not ok_b:
        misses.append("INTERP (b) LLR signs")

    # Compare interpolation with the nearest occasion
    print(f"weights 0 and 128 against the SPLIT {split} detection: {split_mismatch} PRBs differ (target 0)")
    if split_mismatch:
        misses.append("INTERP weights 0 and 128 against SPLIT")
    print("(e) error against the sent symbols at 20 to 30 dB SNR, dB of Es, model and float, and the "
          "PRBs in which the model's INTERP error is lower")
    print(f"    {'Doppler':>8} {'H':<12} {'PRBs':>5} {'INTERP':>8} {'SPLIT':>8} {'float INTERP':>13} "
          f"{'float SPLIT':>12} {'PRBs lower':>11}")
    ok_e = True
    for doppler in sorted(sent):
        rows = [(h_kind, sent[doppler][h_kind]) for h_kind in ("exact H", "estimated H")
                if h_kind in sent[doppler]]
        pooled = [sum((entry[slot] for _, entry in rows), []) for slot in range(5)]
        for h_kind, entry in rows + [("both", pooled)]:
            figures = [10 * np.log10(np.mean(np.concatenate(values))) for values in entry[:4]]
            verdict = ""
            if h_kind == "both" and doppler > 0:
                lower = figures[0] < figures[1]
                verdict = "lower" if lower else "NOT LOWER"
                ok_e &= lower
            print(f"    {doppler:>6.0f} Hz {h_kind:<12} {len(entry[0]):>5} {figures[0]:>8.2f} "
                  f"{figures[1]:>8.2f} {figures[2]:>13.2f} {figures[3]:>12.2f} {sum(entry[4]):>11}  {verdict}")
    missing = [value for value in reference.DOPPLER_HZ if value > 0 and value not in sent]
    ok_e &= not missing
    print(f"    at every nonzero Doppler value INTERP must be lower than SPLIT: {'pass' if ok_e else 'MISS'}"
          + (f" (no PRB at {missing} Hz)" if missing else ""))
    if not ok_e:
        misses.append("INTERP (e) against SPLIT")
    ok_static = static_count > 0 and not static_differ
    print(f"    at 0 Hz with exact H INTERP must equal SPLIT: {len(static_differ)} of {static_count} PRBs "
          f"differ: {'pass' if ok_static else 'MISS'}")
    if static_differ:
        print(f"    differing PRBs: {static_differ[:10]}")
    if not ok_static:
        misses.append("INTERP (e) equality at 0 Hz")

    print(f"accuracy INTERP: {time.monotonic() - start:.1f} s")
    return misses


def irc_rx16_part(args):
    """The 16-antenna interference set, M from 9 to 16; returns the misses."""
    built = oyx_model.irc_model_built(16)
    print(f"\naccuracy IRC RX16: shapes with M from 9 to 16, 1 to {irc16.MAX_STREAMS} interfering "
          f"streams; the model's descriptor rule {'takes' if built else 'refuses'} IRC with M above 8, "
          "and the set runs the task functions either way")
    prbs = irc16.interference_set(args.irc_channels, RE_PER_CHANNEL, args.irc16_seed)
    return irc_part(args, prbs, "accuracy IRC RX16", args.irc16_seed)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--max-m", type=int, choices=[8, 16], default=8,
                        help="largest M of the build; 16 selects the 16-antenna channel sets")
    parser.add_argument("--channels", type=int, default=2000)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--spread-channels", type=int, default=500)
    parser.add_argument("--irc-channels", type=int, default=2000)
    parser.add_argument("--irc-seed", type=int, default=reference.IRC_SEED)
    parser.add_argument("--irc16-seed", type=int, default=irc16.IRC_RX16_SEED)
    parser.add_argument("--interp-channels", type=int, default=2000)
    parser.add_argument("--interp-seed", type=int)
    parser.add_argument("--parts", default="mmse,irc,interp",
                        help="comma-separated parts to run: mmse, irc, interp")
    args = parser.parse_args()
    parts = set(args.parts.split(","))
    wide = args.max_m == 16
    if args.seed is None:
        args.seed = RX16_SEED if wide else 2024
    if args.interp_seed is None:
        args.interp_seed = reference.INTERP_RX16_SEED if wide else reference.INTERP_SEED

    misses = []
    known_zero = False
    lost = 0
    if "mmse" in parts:
        misses, known_zero, lost = mmse_part(args)
    if "irc" in parts:
        if wide:
            print("\naccuracy IRC: the IRC set has M of at most 8, and the 16-antenna build gives "
                  "those jobs the results of the 8-antenna build")
        misses += irc_part(args)
        if wide:
            misses += irc_rx16_part(args)
    if "interp" in parts:
        misses += interp_part(args)

    if known_zero:
        print(f"accuracy: KNOWN-ISSUE (d) {lost} zero LLRs, at most {KNOWN_ZERO_LLRS[args.max_m]} "
              f"listed as {KNOWN_ZERO_NAMES[args.max_m]} in dv/known_issues.txt")
    if misses:
        print("accuracy: MISS on " + ", ".join(misses))
        return 1
    if known_zero:
        print("accuracy: every other target met")
        return 0
    print("accuracy: every target met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
