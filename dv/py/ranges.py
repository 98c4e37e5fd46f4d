#!/usr/bin/env python3
"""Ranges of the model's internal quantities at 1x1 to 8x8."""

import argparse
import sys

import numpy as np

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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--per-shape", type=int, default=40)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    print(f"ranges: every shape 1x1 to 8x8, {args.per_shape} channels each, seed {args.seed}")
    print("sbits is the signed width that holds min to max, limit the signed width of the format")
    outside = study("SNR 0 to 30 dB, received rms 4096", task_set(args.seed, (0, 30), 1.0, args.per_shape))
    study("SNR 30 to 80 dB, received rms 4096", task_set(args.seed + 1, (30, 80), 1.0, args.per_shape))
    outside += study("SNR 0 to 30 dB, received rms 16",
                     task_set(args.seed + 2, (0, 30), 1 / 256, args.per_shape))
    if outside:
        print("ranges: quantities outside their format or not seen at SNR 0 to 30 dB: "
              + ", ".join(outside))
        return 1
    print("ranges: every bounded quantity within its format at SNR 0 to 30 dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
