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
    handle.oyx_c_run_job_words.argtypes = [
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ctypes.c_int,
        ptr(np.uint8, flags="C_CONTIGUOUS"),
        ctypes.c_uint32,
        ctypes.c_uint32,
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ptr(np.uint8, flags="C_CONTIGUOUS"),
        ctypes.c_int,
    ]
    handle.oyx_c_run_job_words.restype = ctypes.c_int
    handle.oyx_c_check_desc_words.argtypes = [ptr(np.uint32, flags="C_CONTIGUOUS"), ctypes.c_int]
    handle.oyx_c_check_desc_words.restype = ctypes.c_int
    handle.oyx_c_run_job_build.argtypes = [
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ctypes.c_int,
        ctypes.c_int,
        ptr(np.uint8, flags="C_CONTIGUOUS"),
        ctypes.c_uint32,
        ctypes.c_uint32,
        ptr(np.uint32, flags="C_CONTIGUOUS"),
        ptr(np.uint8, flags="C_CONTIGUOUS"),
        ctypes.c_int,
    ]
    handle.oyx_c_run_job_build.restype = ctypes.c_int
    handle.oyx_c_check_desc_build.argtypes = [ptr(np.uint32, flags="C_CONTIGUOUS"), ctypes.c_int, ctypes.c_int]
    handle.oyx_c_check_desc_build.restype = ctypes.c_int
    handle.oyx_c_mix.argtypes = [
        ctypes.c_int,
        ctypes.c_int,
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
    ]
    handle.oyx_c_mix.restype = ctypes.c_int
    handle.oyx_c_interp_prb.argtypes = [
        ctypes.c_int,
        ctypes.c_int,
        ctypes.c_int,
        ctypes.c_int,
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ctypes.c_uint32,
        ptr(np.int16, flags="C_CONTIGUOUS"),
        ctypes.c_int,
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ctypes.c_int,
        ptr(np.int16, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
        ptr(np.int16, flags="C_CONTIGUOUS"),
        ptr(np.int8, flags="C_CONTIGUOUS"),
        ptr(np.int32, flags="C_CONTIGUOUS"),
    ]
    handle.oyx_c_interp_prb.restype = ctypes.c_int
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


DESC_WORDS = 20


def _desc_words(desc):
    words = np.ascontiguousarray(desc, dtype=np.uint32)
    if not 16 <= words.size <= DESC_WORDS:
        raise ValueError(f"a descriptor has 16 to {DESC_WORDS} words, not {words.size}")
    return words


def run_job(desc, memory, base, max_m=8):
    """Run one job on a byte array that starts at address base; returns the record words.

    desc has 16 to 20 words, and missing weight words read as zero. max_m is
    the largest M of the build, 8 or 16.
    """
    record, outside, _ = run_job_traced(desc, memory, base, max_m)
    return record, outside


def run_job_traced(desc, memory, base, max_m=8):
    """Run one job and also return the dead-layer masks of its tasks.

    The masks are PRB-major then occasion, bit k set when layer k of that
    task is dead; an invalid descriptor gives none.
    """
    words = _desc_words(desc)
    record = np.zeros(8, dtype=np.uint32)
    dead = np.zeros(2 * 273, dtype=np.uint8)
    outside = lib().oyx_c_run_job_build(
        words, words.size, int(max_m), memory, base, memory.size, record, dead, dead.size
    )
    if outside < 0:
        raise ValueError(f"oyx_c_run_job_build refused {words.size} words on a build of largest M {max_m}")
    prb_count = (int(words[2]) >> 16) & 0x1FF
    occasions = 2 if (int(words[1]) >> 16) & 1 else 1
    tasks = prb_count * occasions if (record[0] >> 16) & 0xF == 0 else 0
    return record, outside, dead[:tasks].reshape(-1, occasions) if tasks else dead[:0]


def check_desc(desc, max_m=8):
    """True when a descriptor of 16 to 20 words is valid on the build whose largest M is max_m."""
    words = _desc_words(desc)
    return lib().oyx_c_check_desc_build(words, words.size, int(max_m)) == 1


def irc_model_built(m, max_m=16):
    """True when the model takes an IRC job of m antennas on the build whose largest M is max_m.

    The same descriptor without IRC must be valid, so that a refusal can only
    come from the IRC rule.
    """
    desc = np.zeros(16, dtype=np.uint32)
    desc[1] = (m & 0xF) | (1 << 4) | (2 << 8) | (1 << 12)
    desc[2] = 1 << 16
    desc[3:16] = [0x0000, 0x800, 0, 0x10000, 0x800, 0x20000, 0x800, 0x800,
                  0x30000, 0x200, 0x200, 0x40000, 32]
    if not check_desc(desc, max_m):
        raise ValueError(f"the probe descriptor of M {m} is invalid without IRC")
    desc[1] |= 1 << 17
    return check_desc(desc, max_m)


def weight_words(weights):
    """Descriptor words 16 to 19 for up to 14 interpolation weights."""
    words = np.zeros(4, dtype=np.uint32)
    for sym, value in enumerate(weights):
        words[sym // 4] |= (int(value) & 0xFF) << (8 * (sym % 4))
    return words


def mix(g0, layer0, g1, layer1, a):
    """Mix one layer of two tasks at weight a (0 to 128).

    g0 and g1 are complex rows of M integer entries, and layer0 and layer1
    hold (dead, weight field, exponent). Returns the mixed row and its
    (dead, weight field, exponent).
    """
    m = len(g0)
    g_out = np.zeros(2 * m, dtype=np.int32)
    layer_out = np.zeros(3, dtype=np.int32)

    def row(values):
        values = np.asarray(values)
        parts = np.empty((m, 2), dtype=np.int32)
        parts[:, 0] = values.real
        parts[:, 1] = values.imag
        return np.ascontiguousarray(parts.reshape(-1))

    status = lib().oyx_c_mix(
        m, int(a), row(g0), np.asarray(layer0, dtype=np.int32), row(g1),
        np.asarray(layer1, dtype=np.int32), g_out, layer_out,
    )
    if status != 0:
        raise ValueError(f"oyx_c_mix refused M {m} a {a}")
    return _complex(g_out.reshape(m, 2)), tuple(int(value) for value in layer_out)


def run_interp_prb(h_pair, qm, weights, y, s2=0, r_lower=None):
    """Run one PRB of an INTERP job, MMSE or, with r_lower, IRC.

    h_pair holds the M x N channels of occasions 0 and 1, y is symbols x RE x M,
    and weights holds one weight (0 to 128) per symbol, all with integer parts.
    Per-task values have a leading task axis and mixed values a leading symbol
    axis; dead flags come from the model, as the reference's dead-layer rule needs.
    """
    m, n = h_pair[0].shape
    y = np.asarray(y)
    symbols, num_re = y.shape[0], y.shape[1]
    if r_lower is None:
        irc = 0
        r_parts = np.zeros(2, dtype=np.int32)
    else:
        irc = 1
        r_lower = np.asarray(r_lower)
        r_parts = np.empty((r_lower.size, 2), dtype=np.int32)
        r_parts[:, 0] = r_lower.real
        r_parts[:, 1] = r_lower.imag
    task = np.zeros(2 * n * 5, dtype=np.int32)
    task_g = np.zeros(2 * n * m * 2, dtype=np.int32)
    symbol = np.zeros(symbols * n * 3, dtype=np.int32)
    symbol_g = np.zeros(symbols * n * m * 2, dtype=np.int32)
    x = np.zeros(symbols * num_re * n * 2, dtype=np.int16)
    llr = np.zeros(symbols * num_re * n * qm, dtype=np.int8)
    flags = np.zeros(10, dtype=np.int32)
    status = lib().oyx_c_interp_prb(
        m, n, qm, irc, np.ascontiguousarray(r_parts.reshape(-1)), int(s2),
        np.concatenate([_interleave(h) for h in h_pair]), symbols,
        np.ascontiguousarray(weights, dtype=np.int32), num_re, _interleave(y),
        task, task_g, symbol, symbol_g, x, llr, flags,
    )
    if status != 0:
        raise ValueError(f"oyx_c_interp_prb refused M {m} N {n} QM {qm} with {symbols} symbols")
    task = task.reshape(2, n, 5)
    symbol = symbol.reshape(symbols, n, 3)
    per_task = flags[:8].reshape(2, 4)
    return {
        "dead": task[..., 0].astype(bool),
        "report": task[..., 1].astype(np.uint32),
        "weight": task[..., 2].astype(np.uint32),
        "mse": task[..., 3].astype(np.uint32),
        "exponent": task[..., 4],
        "g": _complex(task_g.reshape(2, n, m, 2)),
        "mixed_dead": symbol[..., 0].astype(bool),
        "mixed_weight": symbol[..., 1].astype(np.uint32),
        "mixed_exponent": symbol[..., 2],
        "mixed_g": _complex(symbol_g.reshape(symbols, n, m, 2)),
        "x": _complex(x.reshape(symbols, num_re, n, 2)),
        "llr": llr.reshape(symbols, num_re, n, qm),
        "singular": [bool(per_task[t, 0]) for t in range(2)],
        "floored": [bool(per_task[t, 1]) for t in range(2)],
        "v": [int(per_task[t, 2]) for t in range(2)],
        "k": [int(per_task[t, 3]) for t in range(2)],
        "sat_count": int(flags[8]),
        "mode": WHT_MODES[int(flags[9])] if irc else None,
    }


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
