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
