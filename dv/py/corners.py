#!/usr/bin/env python3
"""Corner channels: model against floating point at the floored noise."""

import pathlib
import sys

import numpy as np

import oyx_model

CASES = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases" / "corner_tasks.txt"
MSE_BOUND = 1e-3
ERROR_BOUND_DB = -40.0
X_LIMIT = 128.0

# Known corner figures: worst layer x error of a task, in dB of Es, and its bound
KNOWN_FIGURES = [
    ("two equal columns at small noise", "equal_columns_4x4_noise1", -9.1),
    ("column below the smallest scaling shift at zero noise",
     "column_below_smallest_shift_noise0", -14.5),
]
FIGURE_TOLERANCE_DB = 0.5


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


def main():
    print(f"corners: model against float MMSE at the floored noise, cases from {CASES.name}")
    failures = 0
    loose = []
    worst_by_task = {}
    for task in read_cases(CASES):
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

    print(f"corners: {len(loose)} layers with x error above {ERROR_BOUND_DB:.0f} dB of Es, "
          "not counted as failures:")
    for line in loose:
        print(f"  {line}")
    print(f"corners: {failures} failed on flags, MSE (bound {MSE_BOUND}) or singular output")

    # Known figures must not get worse
    worse = 0
    for label, name, figure in KNOWN_FIGURES:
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
    return 1 if failures or worse else 0


if __name__ == "__main__":
    sys.exit(main())
