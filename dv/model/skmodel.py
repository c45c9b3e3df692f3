# ---------------------------------------------------------------------------
# skmodel.py : Python binding of the C reference model
# ---------------------------------------------------------------------------
import ctypes
import functools
import os
import subprocess
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
SOURCE = Path(__file__).resolve().parent / "sk_model.c"
HEADER = SOURCE.with_suffix(".h")

OP_3X3_PAD0 = 0
OP_3X3_PAD1 = 1
OP_1X1 = 2

PARAM_DTYPE = np.dtype(
    [("bias", "<i4"), ("mult", "<i4"), ("shift", "u1"), ("ignored", "u1", 7)]
)


class ModelError(RuntimeError):
    def __init__(self, name, code):
        super().__init__(f"{name} returned {code}")
        self.code = code


class Layer(ctypes.Structure):
    _fields_ = [(name, ctypes.c_int) for name in ("op", "relu", "h", "w", "c", "k")]


# ---------------------------------------------------------------------------
# Build and load
# ---------------------------------------------------------------------------
def build_dir():
    folder = Path(os.environ.get("SK_BUILD", "build/model"))
    return folder if folder.is_absolute() else ROOT / folder


@functools.lru_cache(maxsize=None)
def library():
    target = build_dir() / "libskmodel.so"
    newest = max(SOURCE.stat().st_mtime, HEADER.stat().st_mtime)
    if not target.exists() or target.stat().st_mtime < newest:
        target.parent.mkdir(parents=True, exist_ok=True)

        # Link to a private name first, so a parallel run never loads a half-written file
        partial = target.with_name(f"{target.name}.{os.getpid()}")
        compiler = os.environ.get("CC", "cc")
        subprocess.run(
            [compiler, "-std=c99", "-O2", "-shared", "-fPIC", "-o", str(partial), str(SOURCE)],
            check=True,
        )
        os.replace(partial, target)

    lib = ctypes.CDLL(str(target))
    layer_ptr = ctypes.POINTER(Layer)
    pointer = ctypes.c_void_p
    lib.sk_model_check.argtypes = [layer_ptr]
    lib.sk_model_layer.argtypes = [layer_ptr, pointer, pointer, pointer, pointer, pointer]
    lib.sk_model_direct.argtypes = [layer_ptr, pointer, pointer, pointer]
    lib.sk_model_winograd_acc.argtypes = [layer_ptr, pointer, pointer, pointer]
    lib.sk_model_postproc.argtypes = [layer_ptr, pointer, pointer, pointer]
    lib.sk_model_requant.argtypes = [
        ctypes.c_int64,
        ctypes.c_int32,
        ctypes.c_int32,
        ctypes.c_int,
        ctypes.c_int,
    ]
    lib.sk_model_requant.restype = ctypes.c_int8
    return lib


def _address(array):
    return array.ctypes.data_as(ctypes.c_void_p)


def _call(name, layer, *arrays):
    code = getattr(library(), name)(ctypes.byref(layer), *(_address(array) for array in arrays))
    if code != 0:
        raise ModelError(name, code)


# ---------------------------------------------------------------------------
# Geometry and DRAM formats
# ---------------------------------------------------------------------------
def out_shape(op, h, w, k):
    if op == OP_3X3_PAD0:
        return h - 2, w - 2, k
    return h, w, k


def pack_weights(g):
    """Pack int8 filters g[k][c][r][s] (or g[k][c] for 1x1) into the DRAM byte order."""
    g = np.asarray(g, dtype=np.int8)
    k, c = g.shape[:2]
    taps = g.shape[2:] if g.ndim == 4 else (1, 1)
    kb, cb = -(-k // 8), -(-c // 8)
    padded = np.zeros((kb * 8, cb * 8) + taps, dtype=np.int8)
    padded[:k, :c] = g.reshape((k, c) + taps)

    # [kb][co][cb][ci][r][s] to [kb][cb][ci][co][r][s]
    blocks = padded.reshape((kb, 8, cb, 8) + taps).transpose(0, 2, 3, 1, 4, 5)
    return np.ascontiguousarray(blocks).reshape(-1)


def pack_params(bias, mult, shift):
    table = np.zeros(len(bias), dtype=PARAM_DTYPE)
    table["bias"] = bias
    table["mult"] = mult
    table["shift"] = shift
    return table.view(np.uint8).copy()


def weight_transform(g):
    """Scaled Winograd weight transform (2G) g (2G)^T, shape [k][c][4][4]."""
    g2 = np.array([[2, 0, 0], [1, 1, 1], [1, -1, 1], [0, 0, 2]], dtype=np.int64)
    return np.einsum("ir,kcrs,js->kcij", g2, np.asarray(g, dtype=np.int64), g2).astype(np.int16)


# ---------------------------------------------------------------------------
# Model calls
# ---------------------------------------------------------------------------
def check(op, relu, h, w, c, k):
    """Return the model's code for a layer: 0 when it is within the limits."""
    return library().sk_model_check(ctypes.byref(Layer(op, relu, h, w, c, k)))


def _layer(op, relu, x, k):
    h, w, c = x.shape
    return Layer(op, int(relu), h, w, c, k)


def _check_weights(op, x, wt, k):
    blocks = -(-k // 8) * -(-x.shape[2] // 8)
    expected = blocks * (64 if op == OP_1X1 else 576)
    if wt.size != expected:
        raise ValueError(f"packed weights hold {wt.size} bytes, the layer needs {expected}")


def layer(op, relu, x, wt, par):
    """Run one layer. Returns the int8 output and the int32 accumulations."""
    x = np.ascontiguousarray(x, dtype=np.int8)
    wt = np.ascontiguousarray(wt, dtype=np.int8)
    par = np.ascontiguousarray(par, dtype=np.uint8)
    k = par.size // 16
    _check_weights(op, x, wt, k)
    shape = out_shape(op, *x.shape[:2], k)
    out = np.zeros(shape, dtype=np.int8)
    acc = np.zeros(shape, dtype=np.int32)
    _call("sk_model_layer", _layer(op, relu, x, k), x, wt, par, out, acc)
    return out, acc


def direct(op, x, wt, k):
    x = np.ascontiguousarray(x, dtype=np.int8)
    wt = np.ascontiguousarray(wt, dtype=np.int8)
    _check_weights(op, x, wt, k)
    acc = np.zeros(out_shape(op, *x.shape[:2], k), dtype=np.int32)
    _call("sk_model_direct", _layer(op, 0, x, k), x, wt, acc)
    return acc


def winograd_acc(op, x, u):
    """Winograd-domain convolution with transformed weights u[k][c][4][4]."""
    x = np.ascontiguousarray(x, dtype=np.int8)
    u = np.ascontiguousarray(u, dtype=np.int16)
    k = u.shape[0]
    if u.size != k * x.shape[2] * 16:
        raise ValueError(f"transformed weights {u.shape} do not match {x.shape[2]} channels")
    acc = np.zeros(out_shape(op, *x.shape[:2], k), dtype=np.int64)
    _call("sk_model_winograd_acc", _layer(op, 0, x, k), x, u, acc)
    return acc


def postproc(op, relu, h, w, acc, par):
    acc = np.ascontiguousarray(acc, dtype=np.int64)
    par = np.ascontiguousarray(par, dtype=np.uint8)
    k = par.size // 16
    if acc.shape != out_shape(op, h, w, k):
        raise ValueError(f"accumulations of shape {acc.shape} do not match the layer")
    out = np.zeros(acc.shape, dtype=np.int8)
    # The channel count does not enter post-processing
    _call("sk_model_postproc", Layer(op, int(relu), h, w, 1, k), acc, par, out)
    return out


def requant(acc, bias, mult, shift, relu):
    return int(library().sk_model_requant(acc, bias, mult, shift, int(relu)))
