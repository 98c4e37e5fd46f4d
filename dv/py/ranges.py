#!/usr/bin/env python3
"""Ranges of the model's internal quantities at 1x1 to 8x8."""

import argparse
import sys

import numpy as np

import accuracy
import corners
import oyx_model
import reference

# Quantity, signed width of its format (0 for full width), format
FORMATS = [
    ("P_n", 0, "unsigned, full width"),
    ("v", 0, "noise shift"),
    ("ys", 25, "unsigned 24, RSQRT output"),
    ("Sg", 0, "unsigned, Fs ys"),
    ("b_n", 0, "column shift"),
    ("A", 24, "signed 24, 22 fraction bits"),
    ("nrm", 0, "unsigned, full width"),
    ("p_j", 0, "signed, full width"),
    ("s", 0, "pivot shift, -1 to 17"),
    ("y", 25, "unsigned 24, RSQRT output"),
    ("y2", 0, "unsigned, rnd(y y, 22)"),
    ("c_j", 0, "signed, rnd(rnd(p_j) y2, 22)"),
    ("Q", 24, "signed 24, 22 fraction bits"),
    ("mse", 25, "unsigned 24, 24 fraction bits"),
    ("sinr8", 25, "unsigned 24, 8 fraction bits"),
    ("t2", 0, "gain shift"),
    ("gm", 25, "unsigned 24, gain mantissa"),
    ("S", 0, "signed, full width, 44 fraction bits"),
    ("G", 16, "signed 16, row exponent"),
    ("X_raw", 0, "exponent before sat_8"),
    ("X", 8, "signed 8"),
    ("U", 25, "unsigned 24, SINR in units of 2^(t1-23)"),
    ("Pw", 0, "unsigned, U CQ"),
    ("we0", 0, "weight exponent before the limits"),
    ("wm", 17, "unsigned 16, weight mantissa"),
    ("we", 6, "weight exponent, 0 to 31"),
    ("acc", 0, "signed, full width"),
    ("x", 16, "signed 16, 8 fraction bits"),
    ("z", 0, "signed, 8 fraction bits of A"),
    ("t", 0, "signed, d1 - d0"),
    ("llr", 0, "before the clamp to -127 to 127"),
]


# IRC quantity, lowest and highest value of its format (None when unbounded),
# kind and format. A "bound" quantity fails the run outside its format, a "psd"
# one only in a CHOLESKY PRB without a floored pivot, and a "sat" one is
# counted where it saturates.
SIGNED24 = (-(1 << 23), (1 << 23) - 1)
IRC_FORMATS = [
    ("irc_e", 7, 22, "bound", "PRB exponent, 7 to 22"),
    ("irc_D", None, None, "info", "pivot after the floor, exact"),
    ("irc_u", 1, 11, "bound", "pivot shift, 1 to 11"),
    ("irc_y", 0, (1 << 24) - 1, "bound", "unsigned 24, RSQRT output"),
    ("irc_P", *SIGNED24, "psd", "signed 24, rnd(P) before sat_24"),
    ("irc_L", *SIGNED24, "psd", "signed 24, L before sat_24"),
    ("irc_S", *SIGNED24, "sat", "signed 24, rnd(S) before sat_24"),
    ("irc_Wx", *SIGNED24, "sat", "signed 24, Wx before sat_24"),
    ("irc_wsum", None, None, "info", "largest absolute row sum of Wx"),
    ("irc_wa", None, None, "info", "bitlen(wsum)"),
    ("irc_hb", 0, 16, "bound", "bitlen(hmax)"),
    ("irc_k", None, 15, "bound", "task shift k_t, at most 15"),
    ("irc_Z", None, None, "info", "whitening sum, exact"),
    ("irc_Ht", -(1 << 15), (1 << 15) - 1, "bound", "signed 16, H~ parts"),
    ("irc_Sf", None, None, "info", "fold sum, exact"),
    ("irc_fold_sh", None, None, "info", "fold shift sh"),
    ("irc_Gf", -(1 << 15), (1 << 15) - 1, "bound", "signed 16, G' after sat_16"),
    ("irc_Xf_raw", -128, 127, "sat", "X' before sat_8"),
    ("irc_Xf", -128, 127, "bound", "signed 8, X'"),
    ("X_raw", -128, 127, "sat", "X of the whitened task before sat_8"),
    ("mse", 0, (1 << 24) - 1, "sat", "unsigned 24, 2^24 or more makes the layer dead"),
]


def bits_signed(low, high):
    """Signed width that holds low to high."""
    width = 1
    while not (-(1 << (width - 1)) <= low and high <= (1 << (width - 1)) - 1):
        width += 1
    return width


def study(label, tasks):
    oyx_model.ranges_start()
    count = 0
    for task in tasks:
        oyx_model.run_task(task["h"], task["s2"], task["qm"], task["y"])
        count += 1
    table = oyx_model.ranges_stop()

    print(f"\n{label}: {count} tasks")
    print(f"{'quantity':<8} {'min':>18} {'max':>18} {'min |nonzero|':>14} {'sbits':>5} {'limit':>6}  format")
    overflow = []
    for name, width, text in FORMATS:
        # A bounded quantity that no task reached is unchecked, so it fails
        if name not in table:
            print(f"{name:<8} {'not seen':>18}")
            if width:
                overflow.append(f"{name} (not seen)")
            continue
        low, high, smallest, _ = table[name]
        used = bits_signed(low, high)
        limit = str(width) if width else "-"
        flag = ""
        if width and used > width:
            flag = "  OUTSIDE"
            overflow.append(name)
        print(f"{name:<8} {low:>18} {high:>18} {smallest:>14} {used:>5} {limit:>6}  {text}{flag}")
    return overflow


def task_set(seed, snr_range, amplitude_scale, count_per_shape):
    for m in range(1, 9):
        for n in range(1, m + 1):
            for trial in range(count_per_shape):
                rng = np.random.default_rng([seed, m, n, trial])
                rho = [(0.0, 0.0), (0.5, 0.5), (0.9, 0.9)][trial % 3]
                spread = 20.0 if trial % 4 == 3 else 0.0
                snr = rng.uniform(*snr_range)
                qm = [2, 4, 6, 8][trial % 4]
                task = reference.make_task(rng, m, n, qm, snr, 12, rho[0], rho[1], spread)
                if amplitude_scale != 1.0:
                    task["h"], _ = reference.quantize(task["h"] * amplitude_scale)
                    task["y"], _ = reference.quantize(task["y"] * amplitude_scale)
                    task["s2"] = int(round(task["s2"] * amplitude_scale**2))
                yield task


def merge(total, table):
    for name, (low, high, smallest, count) in table.items():
        if name not in total:
            total[name] = [low, high, smallest, count]
            continue
        entry = total[name]
        entry[0] = min(entry[0], low)
        entry[1] = max(entry[1], high)
        if smallest and (entry[2] == 0 or smallest < entry[2]):
            entry[2] = smallest
        entry[3] += count


def irc_formats():
    """IRC quantities, then the MMSE quantities of the whitened tasks."""
    formats = list(IRC_FORMATS)
    named = {item[0] for item in formats}
    for name, width, text in FORMATS:
        if name in named:
            continue
        if width:
            formats.append((name, -(1 << (width - 1)), (1 << (width - 1)) - 1, "bound", text))
        else:
            formats.append((name, None, None, "info", text))
    return formats


def irc_study(label, prbs):
    """Ranges over IRC PRBs, collected per PRB to count where each limit is reached."""
    formats = irc_formats()
    total = {}
    beyond = {item[0]: 0 for item in formats}
    beyond_strict = {item[0]: 0 for item in formats}
    at_limit = {item[0]: 0 for item in formats}
    failures = []
    modes = {}
    count = 0
    for prb in prbs:
        oyx_model.ranges_start()
        out = oyx_model.run_irc_prb(prb["r"], prb["h"], prb["qm"], prb["y"])
        table = oyx_model.ranges_stop()
        merge(total, table)
        count += 1
        strict = out["mode"] == "CHOLESKY" and not out["irc_floored"]
        kind_of = "CHOLESKY" if strict else (out["mode"] + (" floored" if out["irc_floored"] else ""))
        modes[kind_of] = modes.get(kind_of, 0) + 1
        for name, low, high, kind, _ in formats:
            if name not in table:
                continue
            seen_low, seen_high = table[name][:2]
            out_low = low is not None and seen_low < low
            out_high = high is not None and seen_high > high
            if out_low or out_high:
                beyond[name] += 1
                beyond_strict[name] += strict
                if kind == "bound" or (kind == "psd" and strict):
                    failures.append(f"{name} in PRB {prb.get('name', count - 1)}")
            if (low is not None and seen_low == low) or (high is not None and seen_high == high):
                at_limit[name] += 1

    print(f"\n{label}: {count} PRBs, " + ", ".join(f"{name} {value}" for name, value in sorted(modes.items())))
    print(f"{'quantity':<11} {'min':>16} {'max':>16} {'min |nonzero|':>14} {'limits':>20} "
          f"{'beyond':>7} {'at limit':>8}  format")
    for name, low, high, kind, text in formats:
        if name not in total:
            print(f"{name:<11} {'not seen':>16}")
            if kind != "info":
                failures.append(f"{name} not seen")
            continue
        seen_low, seen_high, smallest, _ = total[name]
        limits = "-" if low is None and high is None else \
            f"{'' if low is None else low}..{'' if high is None else high}"
        flag = ""
        if beyond[name] and kind == "bound":
            flag = "  OUTSIDE"
        elif beyond[name]:
            flag = f"  outside in {beyond_strict[name]} CHOLESKY PRBs without a floored pivot"
        print(f"{name:<11} {seen_low:>16} {seen_high:>16} {smallest:>14} {limits:>20} "
              f"{beyond[name]:>7} {at_limit[name]:>8}  {text}{flag}")
    print("beyond and at limit count the PRBs in which a value lies outside the format or on its "
          "limit")
    return failures


def scaled_prbs(prbs, amplitude):
    """The same PRBs at another received level, requantized."""
    for prb in prbs:
        prb = dict(prb)
        prb["h"] = [reference.quantize(h * amplitude)[0] for h in prb["h"]]
        prb["y"] = [reference.quantize(y * amplitude)[0] for y in prb["y"]]
        lower = prb["r"] * amplitude**2
        prb["r"] = np.rint(lower.real) + 1j * np.rint(lower.imag)
        yield prb


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--per-shape", type=int, default=40)
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--irc-prbs", type=int, default=2000)
    args = parser.parse_args()

    print(f"ranges: every shape 1x1 to 8x8, {args.per_shape} channels each, seed {args.seed}")
    print("sbits is the signed width that holds min to max, limit the signed width of the format")
    outside = study("SNR 0 to 30 dB, received rms 4096", task_set(args.seed, (0, 30), 1.0, args.per_shape))
    study("SNR 30 to 80 dB, received rms 4096", task_set(args.seed + 1, (30, 80), 1.0, args.per_shape))
    outside += study("SNR 0 to 30 dB, received rms 16",
                     task_set(args.seed + 2, (0, 30), 1 / 256, args.per_shape))

    # IRC channel set at two received levels, and the IRC corners
    def irc_set():
        return (prb for _, prb in reference.interference_set(args.irc_prbs, accuracy.RE_PER_CHANNEL))

    print(f"\nranges IRC: interference channel set, {args.irc_prbs} PRBs, seed {reference.IRC_SEED}")
    irc_failures = irc_study("IRC set, received rms 4096", irc_set())
    irc_failures += irc_study("IRC set, received rms 16", scaled_prbs(irc_set(), 1 / 256))
    irc_failures += irc_study("IRC corners", corners.irc_corner_prbs())

    if outside:
        print("ranges: quantities outside their format or not seen at SNR 0 to 30 dB: "
              + ", ".join(outside))
    if irc_failures:
        shown = irc_failures[:20]
        print(f"ranges IRC: {len(irc_failures)} quantities outside a format they cannot leave, or not seen: "
              + ", ".join(shown) + (" ..." if len(irc_failures) > len(shown) else ""))
    if outside or irc_failures:
        return 1
    print("ranges: every bounded quantity within its format at SNR 0 to 30 dB, MMSE and IRC")
    return 0


if __name__ == "__main__":
    sys.exit(main())
