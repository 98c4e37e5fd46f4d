#!/usr/bin/env python3
"""Ranges of the model's internal quantities at every shape of either build."""

import argparse
import sys

import numpy as np

import accuracy
import corners
import oyx_model
import reference

# Seed of the 16-antenna task sets
RX16_SEED = 1607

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


def task_set(seed, snr_range, amplitude_scale, count_per_shape, antennas=range(1, 9)):
    for m in antennas:
        for n in range(1, min(m, 8) + 1):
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


def irc16_study(count):
    """IRC ranges of the 16-antenna set at two received levels and of its corners."""
    import irc16

    def irc_set():
        return (prb for _, prb in irc16.interference_set(count, accuracy.RE_PER_CHANNEL))

    print(f"\nranges IRC: 16-antenna interference channel set, {count} PRBs, seed {irc16.IRC_RX16_SEED}")
    failures = irc_study("IRC RX16 set, received rms 4096", irc_set())
    failures += irc_study("IRC RX16 set, received rms 16", scaled_prbs(irc_set(), 1 / 256))
    failures += irc_study("IRC RX16 corners", irc16.corner_prbs())

    pivot_margins("IRC RX16 set", irc_set())
    return failures


def pivot_margins(label, prbs):
    """Smallest pivot of each CHOLESKY PRB against its largest diagonal entry, by M."""
    margins = {}
    floored = 0
    for prb in prbs:
        m = prb["m"]
        oyx_model.ranges_start()
        out = oyx_model.run_irc_prb(prb["r"], prb["h"], prb["qm"], prb["y"])
        table = oyx_model.ranges_stop()
        if out["mode"] != "CHOLESKY" or "irc_D" not in table:
            continue
        floored += out["irc_floored"]

        # Both in units of 2^(-2e)
        d_max = max(int(np.real(prb["r"][reference.lower_index(i, i)])) for i in range(m)) * 4 ** out["e"]
        margins.setdefault(m, []).append(10 * np.log10(table["irc_D"][0] / d_max))
    print(f"\n{label}: smallest pivot after the floor against the largest diagonal entry, "
          "floor at -60.2 dB")
    print(f"{'M':>3} {'PRBs':>6} {'min dB':>8} {'1% dB':>8} {'median dB':>10} {'within 10 dB of the floor':>26}")
    for m in sorted(margins):
        values = np.array(margins[m])
        near = int(np.sum(values < -50.2))
        print(f"{m:>3} {values.size:>6} {values.min():>8.1f} {np.percentile(values, 1):>8.1f} "
              f"{np.median(values):>10.1f} {near:>26}")
    print(f"CHOLESKY PRBs with a floored pivot: {floored}")


def scaled_prbs(prbs, amplitude):
    """The same PRBs at another received level, requantized."""
    for prb in prbs:
        prb = dict(prb)
        prb["h"] = [reference.quantize(h * amplitude)[0] for h in prb["h"]]
        prb["y"] = [reference.quantize(y * amplitude)[0] for y in prb["y"]]
        lower = prb["r"] * amplitude**2
        prb["r"] = np.rint(lower.real) + 1j * np.rint(lower.imag)
        yield prb


# Quantities of the filter mix, lowest and highest value of their format
# (None when unbounded) and format; every one fails the run outside it
INTERP_FORMATS = [
    ("align", 0, None, "alignment shift X - Zt"),
    ("m_aligned", -(1 << 15), (1 << 15) - 1, "signed 16, aligned mantissa m't"),
    ("m_diff", -(1 << 16), (1 << 16) - 1, "signed 17, m'1 - m'0"),
    ("m_product", -(1 << 23), (1 << 23) - 1, "signed 24, a (m'1 - m'0)"),
    ("m_sum", -(1 << 22), (1 << 22) - 1, "signed 23, 128 m'0 + a (m'1 - m'0)"),
    ("G_mix", -(1 << 15), (1 << 15) - 1, "signed 16, mixed entry"),
    ("X_mix", -128, 127, "signed 8, mixed row exponent"),
    ("w_shift", 0, None, "weight alignment E - wet"),
    ("w_aligned", 0, (1 << 16) - 1, "unsigned 16, aligned weight w't"),
    ("w_diff", -(1 << 16), (1 << 16) - 1, "signed 17, w'1 - w'0"),
    ("v", 0, (1 << 23) - 1, "unsigned 23, 128 w'0 + a (w'1 - w'0)"),
    ("we_mix", 1, 31, "weight exponent, 1 to 31"),
    ("wm_mix", 1 << 15, (1 << 16) - 1, "unsigned 16 with its leading one"),
]

# Model probes of the mix, and their formats
INTERP_PROBES = [
    ("mix_align", 0, None, "alignment shift X - min(Z0, Z1)"),
    ("mix_G", -(1 << 15), (1 << 15) - 1, "signed 16, mixed entry"),
    ("mix_v", 0, (1 << 23) - 1, "unsigned 23, mixed weight before normalization"),
    ("mix_wm", 1 << 15, (1 << 16) - 1, "unsigned 16 with its leading one"),
    ("mix_we", 1, 31, "weight exponent, 1 to 31"),
]


def rnd(values, shift):
    """rnd(v, k) of the specification for k >= 0, elementwise on int64."""
    shift = np.asarray(shift, dtype=np.int64)
    clipped = np.clip(shift, 1, 40)
    return np.where(shift > 0, (values + (np.int64(1) << (clipped - 1))) >> clipped, values)


def bitlen(values):
    """Bit length of non-negative int64 values."""
    values = np.asarray(values, dtype=np.int64)
    length = np.zeros(values.shape, dtype=np.int64)
    rest = values.copy()
    while np.any(rest):
        length += rest > 0
        rest >>= 1
    return length


def mix_rows(out, weights):
    """The filter mix of one PRB from its two tasks' stored rows, exponents and weights.

    Written from the Arithmetic section independently of the model. Returns
    the mixed rows, exponents and weight fields (symbols x N), and the
    intermediate values of the symbols with 0 < a < 128 and no dead layer.
    """
    g = out["g"]
    parts = [np.stack([g[t].real, g[t].imag], axis=-1).astype(np.int64) for t in range(2)]
    x0, x1 = (out["exponent"][t].astype(np.int64) for t in range(2))
    field = [out["weight"][t].astype(np.int64) for t in range(2)]
    dead = out["dead"][0] | out["dead"][1]
    symbols = len(weights)
    n, m = g.shape[1], g.shape[2]
    rows = np.zeros((symbols, n, m, 2), dtype=np.int64)
    exponent = np.zeros((symbols, n), dtype=np.int64)
    weight = np.zeros((symbols, n), dtype=np.int64)
    seen = {name: [] for name, _, _, _ in INTERP_FORMATS}

    # Find the common exponent, an all-zero row taking the other one
    zero0 = ~np.any(parts[0] != 0, axis=(1, 2))
    zero1 = ~np.any(parts[1] != 0, axis=(1, 2))
    z0 = np.where(zero0, x1, x0)
    z1 = np.where(zero1, x0, x1)
    top = np.maximum(z0, z1)
    aligned0 = rnd(parts[0], (top - z0)[:, None, None])
    aligned1 = rnd(parts[1], (top - z1)[:, None, None])

    # Align the weights from their stored fields
    we0, we1 = field[0] >> 15, field[1] >> 15
    wt0 = np.where(we0 != 0, (1 << 15) + (field[0] & 0x7FFF), 0)
    wt1 = np.where(we1 != 0, (1 << 15) + (field[1] & 0x7FFF), 0)
    wtop = np.maximum(we0, we1)
    w0 = rnd(wt0, wtop - we0)
    w1 = rnd(wt1, wtop - we1)

    for s, a in enumerate(weights):
        if a == 0 or a == reference.WEIGHT_ONE:
            t = 0 if a == 0 else 1
            rows[s] = parts[t]
            exponent[s] = out["exponent"][t]
            weight[s] = field[t]
            continue
        live = ~dead
        diff = aligned1 - aligned0
        product = a * diff
        total = (reference.WEIGHT_ONE * aligned0) + product
        entry = rnd(total, 7)
        rows[s] = np.where(live[:, None, None], entry, 0)
        exponent[s] = np.where(live, top, 0)

        v = reference.WEIGHT_ONE * w0 + a * (w1 - w0)
        length = bitlen(v)
        we = wtop + length - 23
        keep = live & (wtop > 0) & (v > 0) & (we >= 1)
        wm = np.where(length >= 16, v >> np.clip(length - 16, 0, 40), v << np.clip(16 - length, 0, 40))
        weight[s] = np.where(keep, (we << 15) | (wm & 0x7FFF), 0)

        seen["align"].append(np.concatenate([(top - z0)[live], (top - z1)[live]]))
        seen["m_aligned"].append(np.concatenate([aligned0[live].ravel(), aligned1[live].ravel()]))
        seen["m_diff"].append(diff[live].ravel())
        seen["m_product"].append(product[live].ravel())
        seen["m_sum"].append(total[live].ravel())
        seen["G_mix"].append(entry[live].ravel())
        seen["X_mix"].append(top[live])
        weighed = live & (wtop > 0)
        seen["w_shift"].append(np.concatenate([(wtop - we0)[weighed], (wtop - we1)[weighed]]))
        seen["w_aligned"].append(np.concatenate([w0[weighed], w1[weighed]]))
        seen["w_diff"].append((w1 - w0)[weighed])
        seen["v"].append(v[weighed])
        seen["we_mix"].append(we[keep])
        seen["wm_mix"].append(wm[keep])
    return rows, exponent, weight, seen


def interp_prbs(count, seed, amplitude, irc_share=0.25, shapes=reference.INTERP_SHAPES):
    """PRBs of the Doppler channel set at a received level scaled by amplitude."""
    for _, prb in reference.doppler_set(count, seed, irc_share, shapes):
        if amplitude != 1.0:
            prb = dict(prb)
            prb["h"] = [reference.quantize(h * amplitude)[0] for h in prb["h"]]
            prb["y"], _ = reference.quantize(prb["y"] * amplitude)
            prb["s2"] = int(round(prb["s2"] * amplitude**2))
            if prb["r"] is not None:
                lower = prb["r"] * amplitude**2
                prb["r"] = np.rint(lower.real) + 1j * np.rint(lower.imag)
        yield prb


def interp_study(label, prbs):
    """Ranges of the filter mix and of everything the mixed rows feed, over INTERP PRBs."""
    weights = reference.interp_weights()
    oyx_model.ranges_start()
    count = 0
    mismatch = 0
    totals = {name: [None, None, 0, 0] for name, _, _, _ in INTERP_FORMATS}
    for prb in prbs:
        out = oyx_model.run_interp_prb(prb["h"], prb["qm"], weights, prb["y"], prb["s2"], prb["r"])
        rows, exponent, weight, seen = mix_rows(out, weights)
        got = np.stack([out["mixed_g"].real, out["mixed_g"].imag], axis=-1).astype(np.int64)
        mismatch += int(np.sum(np.any(rows != got, axis=(2, 3)) | (exponent != out["mixed_exponent"])
                               | (weight != out["mixed_weight"])))
        for name, values in seen.items():
            values = np.concatenate(values) if values else np.zeros(0, dtype=np.int64)
            if not values.size:
                continue
            entry = totals[name]
            entry[0] = int(values.min()) if entry[0] is None else min(entry[0], int(values.min()))
            entry[1] = int(values.max()) if entry[1] is None else max(entry[1], int(values.max()))
            nonzero = np.abs(values[values != 0])
            if nonzero.size and (entry[2] == 0 or int(nonzero.min()) < entry[2]):
                entry[2] = int(nonzero.min())
            entry[3] += values.size
        count += 1
    table = oyx_model.ranges_stop()

    print(f"\n{label}: {count} PRBs")
    print(f"mix written from the specification against the model's mixed rows, exponents and weights: "
          f"{mismatch} layer-symbols differ (target 0)")
    failures = [f"{label}: mix differs from the model"] if mismatch else []
    print(f"{'quantity':<10} {'min':>12} {'max':>12} {'min |nonzero|':>14} {'limits':>22} {'count':>9}  format")
    rows = [(name, low, high, text, totals[name]) for name, low, high, text in INTERP_FORMATS]
    for name, low, high, text in INTERP_PROBES:
        entry = table.get(name)
        rows.append((name, low, high, text + ", model probe",
                     None if entry is None else [entry[0], entry[1], entry[2], entry[3]]))
    for name, low, high, text, entry in rows:
        if entry is None or entry[0] is None:
            print(f"{name:<10} {'not seen':>12}")
            failures.append(f"{name} not seen")
            continue
        seen_low, seen_high, smallest, seen_count = entry
        limits = f"{'' if low is None else low}..{'' if high is None else high}"
        flag = ""
        if (low is not None and seen_low < low) or (high is not None and seen_high > high):
            flag = "  OUTSIDE"
            failures.append(name)
        print(f"{name:<10} {seen_low:>12} {seen_high:>12} {smallest:>14} {limits:>22} {seen_count:>9}  "
              f"{text}{flag}")

    # Check what the mixed rows feed
    print("equalizer and demapper on the mixed rows (with the task quantities of both occasions):")
    for name in ("X", "acc", "x", "z", "t", "llr", "wm", "we"):
        if name not in table:
            print(f"{name:<10} {'not seen':>12}")
            continue
        low, high, smallest, _ = table[name]
        width, text = next((width, text) for item, width, text in FORMATS if item == name)
        used = bits_signed(low, high)
        flag = ""
        if width and used > width:
            flag = "  OUTSIDE"
            failures.append(f"{label}: {name}")
        print(f"{name:<10} {low:>12} {high:>12} {smallest:>14} {used:>5} sbits, limit "
              f"{width if width else '-':>2}  {text}{flag}")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--max-m", type=int, choices=[8, 16], default=8,
                        help="largest M of the build; 16 selects the shapes with M from 9 to 16")
    parser.add_argument("--per-shape", type=int, default=40)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--irc-prbs", type=int, default=2000)
    parser.add_argument("--interp-prbs", type=int, default=1000)
    args = parser.parse_args()
    wide = args.max_m == 16
    if args.seed is None:
        args.seed = RX16_SEED if wide else 7

    antennas = range(9, 17) if wide else range(1, 9)
    first, last = ("9x1", "16x8") if wide else ("1x1", "8x8")
    print(f"ranges: every shape {first} to {last}, {args.per_shape} channels each, seed {args.seed}")
    print("sbits is the signed width that holds min to max, limit the signed width of the format")
    outside = study("SNR 0 to 30 dB, received rms 4096",
                    task_set(args.seed, (0, 30), 1.0, args.per_shape, antennas))
    study("SNR 30 to 80 dB, received rms 4096", task_set(args.seed + 1, (30, 80), 1.0, args.per_shape, antennas))
    outside += study("SNR 0 to 30 dB, received rms 16",
                     task_set(args.seed + 2, (0, 30), 1 / 256, args.per_shape, antennas))

    # IRC channel set at two received levels, and the IRC corners
    def irc_set():
        return (prb for _, prb in reference.interference_set(args.irc_prbs, accuracy.RE_PER_CHANNEL))

    # The IRC set and corners have M of at most 8, so they run on both builds
    print(f"\nranges IRC: interference channel set, {args.irc_prbs} PRBs, seed {reference.IRC_SEED}"
          + (", M of at most 8" if wide else ""))
    irc_failures = irc_study("IRC set, received rms 4096", irc_set())
    irc_failures += irc_study("IRC set, received rms 16", scaled_prbs(irc_set(), 1 / 256))
    irc_failures += irc_study("IRC corners", corners.irc_corner_prbs())
    pivot_margins("IRC set", irc_set())
    if wide:
        irc_failures += irc16_study(args.irc_prbs)

    # Run the Doppler channel set with interpolated filters at two received levels
    interp_seed = reference.INTERP_RX16_SEED if wide else reference.INTERP_SEED
    shapes = reference.INTERP_RX16_SHAPES if wide else reference.INTERP_SHAPES
    irc_share = 0.0 if wide else 0.25
    print(f"\nranges INTERP: Doppler channel set, {args.interp_prbs} PRBs, seed {interp_seed}"
          + (", shapes with M from 9 to 16, MMSE only" if wide else ""))
    interp_failures = interp_study("INTERP set, received rms 4096",
                                   interp_prbs(args.interp_prbs, interp_seed, 1.0, irc_share, shapes))
    interp_failures += interp_study("INTERP set, received rms 16",
                                    interp_prbs(args.interp_prbs, interp_seed, 1 / 256, irc_share, shapes))

    if outside:
        print("ranges: quantities outside their format or not seen at SNR 0 to 30 dB: "
              + ", ".join(outside))
    if irc_failures:
        shown = irc_failures[:20]
        print(f"ranges IRC: {len(irc_failures)} quantities outside a format they cannot leave, or not seen: "
              + ", ".join(shown) + (" ..." if len(irc_failures) > len(shown) else ""))
    if interp_failures:
        print(f"ranges INTERP: {len(interp_failures)} quantities outside their format, not seen, or a "
              "mix that differs: " + ", ".join(interp_failures[:20]))
    if outside or irc_failures or interp_failures:
        return 1
    print("ranges: every bounded quantity within its format at SNR 0 to 30 dB, MMSE, IRC and INTERP")
    return 0


if __name__ == "__main__":
    sys.exit(main())
