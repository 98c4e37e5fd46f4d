"""Python binding of the bit-exact C++ model."""

import ctypes
import os

import numpy as np

_HERE = os.path.dirname(os.path.abspath(__file__))
_DEFAULT_LIB = os.path.join(_HERE, "..", "..", "build", "model", "liboyx_model.so")

_lib = None


def lib():
    """Load the shared model library once."""
    global _lib
    if _lib is not None:
        return _lib
    path = os.environ.get("OYX_MODEL_LIB", _DEFAULT_LIB)
    if not os.path.exists(path):
        raise FileNotFoundError(f"model library {path} not built, run make -C dv/model shared")
    handle = ctypes.CDLL(path)

    ptr = np.ctypeslib.ndpointer
    handle.oyx_c_rsqrt.argtypes = [ctypes.c_uint32]
    handle.oyx_c_rsqrt.restype = ctypes.c_uint32
    handle.oyx_c_recip.argtypes = [ctypes.c_uint32]
    handle.oyx_c_recip.restype = ctypes.c_uint32
    handle.oyx_c_task.argtypes = [
        ctypes.c_int,
        ctypes.c_int,
        ctypes.c_int,
        ptr(np.int16, flags="C_CONTIGUOUS"),
        ctypes.c_uint32,
        ctypes.c_int,
        ptr(np.int16, flags="C_CONTIGUOUS"),
        ptr(np.int16, flags="C_CONTIGUOUS"),
        ptr(np.int8, flags="C_CONTIGUOUS"),
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
    ]
    handle.oyx_c_task.restype = ctypes.c_int
    handle.oyx_c_irc_prb.argtypes = [
        ctypes.c_int,
        ctypes.c_int,
        ctypes.c_int,
        ctypes.c_int,
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int16, flags="C_CONTIGUOUS"),
        ctypes.c_int,
        ptr(np.int16, flags="C_CONTIGUOUS"),
        ptr(np.int16, flags="C_CONTIGUOUS"),
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ptr(np.int16, flags="C_CONTIGUOUS"),
        ptr(np.int8, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
    ]
    handle.oyx_c_irc_prb.restype = ctypes.c_int
    handle.oyx_c_run_job.argtypes = [
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ptr(np.uint8, flags="C_CONTIGUOUS"),
        ctypes.c_uint32,
        ctypes.c_uint32,
        ptr(np.uint32, flags="C_CONTIGUOUS"),
    ]
    handle.oyx_c_run_job.restype = ctypes.c_int
    handle.oyx_c_check_desc.argtypes = [ptr(np.uint32, flags="C_CONTIGUOUS")]
    handle.oyx_c_check_desc.restype = ctypes.c_int
    handle.oyx_c_range_start.argtypes = []
    handle.oyx_c_range_stop.argtypes = []
    handle.oyx_c_range_count.restype = ctypes.c_int
    handle.oyx_c_range_name.argtypes = [ctypes.c_int]
    handle.oyx_c_range_name.restype = ctypes.c_char_p
    handle.oyx_c_range_get.argtypes = [
        ctypes.c_int,
        ctypes.POINTER(ctypes.c_int64),
        ctypes.POINTER(ctypes.c_int64),
        ctypes.POINTER(ctypes.c_uint64),
        ctypes.POINTER(ctypes.c_uint64),
    ]
    _lib = handle
    return _lib


def _interleave(values):
    values = np.asarray(values)
    out = np.empty(values.shape + (2,), dtype=np.int16)
    out[..., 0] = values.real
    out[..., 1] = values.imag
    return np.ascontiguousarray(out.reshape(-1))


def run_task(h, s2, qm, y):
    """Run one task. h is M x N and y is RE x M, both complex with integer parts."""
    m, n = h.shape
    num_re = y.shape[0]
    x = np.zeros(num_re * n * 2, dtype=np.int16)
    llr = np.zeros(num_re * n * qm, dtype=np.int8)
    report = np.zeros(n, dtype=np.uint32)
    weight = np.zeros(n, dtype=np.uint32)
    mse = np.zeros(n, dtype=np.uint32)
    exponent = np.zeros(n, dtype=np.int32)
    g = np.zeros(n * m * 2, dtype=np.int32)
    flags = np.zeros(4, dtype=np.int32)
    lib().oyx_c_task(
        m, n, qm, _interleave(h), int(s2), num_re, _interleave(y),
        x, llr, report, weight, mse, exponent, g, flags,
    )
    x = x.reshape(num_re, n, 2)
    g = g.reshape(n, m, 2)
    return {
        "x": x[..., 0] + 1j * x[..., 1],
        "llr": llr.reshape(num_re, n, qm),
        "report": report,
        "weight": weight,
        "mse": mse,
        "exponent": exponent,
        "g": g[..., 0] + 1j * g[..., 1],
        "singular": bool(flags[0]),
        "floored": bool(flags[1]),
        "sat_count": int(flags[2]),
        "v": int(flags[3]),
    }


def _complex(values):
    return values[..., 0] + 1j * values[..., 1]


WHT_MODES = {0: "ZERO", 1: "CHOLESKY", 2: "DIAGONAL"}


def run_irc_prb(r_lower, h_list, qm, y_list):
    """Run one IRC PRB of one or two tasks.

    r_lower is the lower triangle of R row by row, and h_list and y_list hold
    the M x N channel and the RE x M samples of each task, all complex with
    integer parts. Per-task results are lists in task order.
    """
    tasks = len(h_list)
    m, n = h_list[0].shape
    num_re = y_list[0].shape[0]
    r_lower = np.asarray(r_lower)
    r_parts = np.empty((r_lower.size, 2), dtype=np.int32)
    r_parts[:, 0] = r_lower.real
    r_parts[:, 1] = r_lower.imag
    h_white = np.zeros(tasks * m * n * 2, dtype=np.int16)
    noise = np.zeros(tasks, dtype=np.uint32)
    shift = np.zeros(tasks, dtype=np.int32)
    prb = np.zeros(4, dtype=np.int32)
    wx = np.zeros(m * m * 2, dtype=np.int32)
    g = np.zeros(tasks * n * m * 2, dtype=np.int32)
    exponent = np.zeros(tasks * n, dtype=np.int32)
    report = np.zeros(tasks * n, dtype=np.uint32)
    weight = np.zeros(tasks * n, dtype=np.uint32)
    mse = np.zeros(tasks * n, dtype=np.uint32)
    x = np.zeros(tasks * num_re * n * 2, dtype=np.int16)
    llr = np.zeros(tasks * num_re * n * qm, dtype=np.int8)
    flags = np.zeros(8, dtype=np.int32)
    status = lib().oyx_c_irc_prb(
        m, n, qm, tasks, np.ascontiguousarray(r_parts.reshape(-1)),
        np.concatenate([_interleave(h) for h in h_list]), num_re,
        np.concatenate([_interleave(y) for y in y_list]),
        h_white, noise, shift, prb, wx, g, exponent, report, weight, mse, x, llr, flags,
    )
    if status != 0:
        raise ValueError(f"oyx_c_irc_prb refused M {m} N {n} with {tasks} tasks")
    h_white = _complex(h_white.reshape(tasks, m, n, 2))
    g = _complex(g.reshape(tasks, n, m, 2))
    x = _complex(x.reshape(tasks, num_re, n, 2))
    llr = llr.reshape(tasks, num_re, n, qm)
    per_layer = [value.reshape(tasks, n) for value in (exponent, report, weight, mse)]
    flags = flags.reshape(2, 4)
    return {
        "mode": WHT_MODES[int(prb[0])],
        "e": int(prb[1]),
        "irc_floored": bool(prb[2]),
        "wa": int(prb[3]),
        "wx": _complex(wx.reshape(m, m, 2)),
        "h_white": list(h_white),
        "noise": [int(value) for value in noise],
        "k": [int(value) for value in shift],
        "g": list(g),
        "exponent": list(per_layer[0]),
        "report": list(per_layer[1]),
        "weight": list(per_layer[2]),
        "mse": list(per_layer[3]),
        "x": list(x),
        "llr": list(llr),
        "singular": [bool(flags[t, 0]) for t in range(tasks)],
        "floored": [bool(flags[t, 1]) for t in range(tasks)],
        "sat_count": [int(flags[t, 2]) for t in range(tasks)],
        "v": [int(flags[t, 3]) for t in range(tasks)],
    }


def run_job(desc, memory, base):
    """Run one job on a byte array that starts at address base; returns the record words."""
    record = np.zeros(8, dtype=np.uint32)
    outside = lib().oyx_c_run_job(
        np.ascontiguousarray(desc, dtype=np.uint32), memory, base, memory.size, record
    )
    return record, outside


def ranges_start():
    lib().oyx_c_range_start()


def ranges_stop():
    """Stop collecting and return {name: (min, max, min nonzero magnitude, count)}."""
    handle = lib()
    handle.oyx_c_range_stop()
    result = {}
    for index in range(handle.oyx_c_range_count()):
        low = ctypes.c_int64()
        high = ctypes.c_int64()
        smallest = ctypes.c_uint64()
        count = ctypes.c_uint64()
        handle.oyx_c_range_get(index, low, high, smallest, count)
        name = handle.oyx_c_range_name(index).decode()
        result[name] = (low.value, high.value, smallest.value, count.value)
    return result
