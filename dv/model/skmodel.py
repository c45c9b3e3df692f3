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

BAD_WEIGHT = 2
BAD_SIZE = 4
GUEST_EMPTY = 5
BANK_OVERFLOW = 6
PAST_END = 7

ARRAYS = 16
BANK_BLOCKS = 64
BLOCK_BYTES = 96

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
    lib.sk_model_transform_weights.argtypes = [layer_ptr, pointer, pointer]
    for name in ("sk_model_kgroup_kbs", "sk_model_kgroups", "sk_model_chunks"):
        getattr(lib, name).argtypes = [layer_ptr]
    lib.sk_model_chunk_first.argtypes = [layer_ptr, ctypes.c_int]
    lib.sk_model_sparse_bytes.argtypes = [layer_ptr, pointer]
    lib.sk_model_sparse_bytes.restype = ctypes.c_long
    lib.sk_model_sparse_pack.argtypes = [layer_ptr, pointer, pointer, pointer, pointer, ctypes.c_long]
    lib.sk_model_sparse_parse.argtypes = [
        layer_ptr,
        ctypes.c_uint64,
        pointer,
        ctypes.c_long,
        pointer,
        pointer,
        pointer,
    ]
    lib.sk_model_sparse_balance.argtypes = [pointer, pointer]
    lib.sk_model_sparse_mark.argtypes = [layer_ptr, pointer, pointer]
    lib.sk_model_sparse_array_blocks.argtypes = [layer_ptr, pointer, pointer, pointer]
    lib.sk_model_sparse_pass_cycles.argtypes = [layer_ptr, pointer, pointer, ctypes.c_int]
    lib.sk_model_sparse_pass_cycles.restype = ctypes.c_long
    lib.sk_model_sparse_layer.argtypes = [
        layer_ptr,
        pointer,
        ctypes.c_uint64,
        pointer,
        ctypes.c_long,
        pointer,
        pointer,
        pointer,
    ]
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


# ---------------------------------------------------------------------------
# Sparse weights
# ---------------------------------------------------------------------------
def _weight_layer(c, k):
    return Layer(OP_3X3_PAD1, 0, 1, 1, c, k)


def _bitmaps(bitmap, c, k):
    bitmap = np.ascontiguousarray(bitmap, dtype=np.uint16)
    if bitmap.shape != (-(-k // 8), -(-c // 8)):
        raise ValueError(f"bitmaps of shape {bitmap.shape} do not match C = {c}, K = {k}")
    return bitmap


def _transformed(u):
    u = np.ascontiguousarray(u, dtype=np.int16)
    if u.ndim != 4 or u.shape[2:] != (4, 4):
        raise ValueError(f"transformed weights of shape {u.shape} are not [k][c][4][4]")
    return u


def kgroup_kbs(c):
    return library().sk_model_kgroup_kbs(ctypes.byref(_weight_layer(c, 1)))


def kgroups(c, k):
    return library().sk_model_kgroups(ctypes.byref(_weight_layer(c, k)))


def chunk_bounds(c):
    """First cb of every chunk of a pass, and CB at the end."""
    layer = ctypes.byref(_weight_layer(c, 1))
    count = library().sk_model_chunks(layer)
    return [library().sk_model_chunk_first(layer, chunk) for chunk in range(count + 1)]


def transform_weights(c, k, wt):
    """Dense 3x3 weights in the DRAM format to u[k][c][4][4], by the C model."""
    wt = np.ascontiguousarray(wt, dtype=np.int8)
    u = np.zeros((k, c, 4, 4), dtype=np.int16)
    _call("sk_model_transform_weights", _weight_layer(c, k), wt, u)
    return u


def sparse_bytes(c, k, occ):
    occ = _bitmaps(occ, c, k)
    return library().sk_model_sparse_bytes(ctypes.byref(_weight_layer(c, k)), _address(occ))


def pack_sparse(u, occ, guest):
    """Sparse stream of the blocks marked in occ, with guest marks as given."""
    u = _transformed(u)
    k, c = u.shape[:2]
    occ, guest = _bitmaps(occ, c, k), _bitmaps(guest, c, k)
    stream = np.zeros(sparse_bytes(c, k, occ), dtype=np.uint8)
    code = library().sk_model_sparse_pack(
        ctypes.byref(_weight_layer(c, k)),
        _address(u),
        _address(occ),
        _address(guest),
        _address(stream),
        stream.size,
    )
    if code != 0:
        raise ModelError("sk_model_sparse_pack", code)
    return stream


def parse_sparse(c, k, stream, wt_addr=0):
    """Read a stream back as u[k][c][4][4], occ and guest; format errors raise ModelError."""
    stream = np.ascontiguousarray(stream, dtype=np.uint8)
    u = np.zeros((k, c, 4, 4), dtype=np.int16)
    occ = np.zeros((-(-k // 8), -(-c // 8)), dtype=np.uint16)
    guest = np.zeros_like(occ)
    code = library().sk_model_sparse_parse(
        ctypes.byref(_weight_layer(c, k)),
        wt_addr,
        _address(stream),
        stream.size,
        _address(u),
        _address(occ),
        _address(guest),
    )
    if code != 0:
        raise ModelError("sk_model_sparse_parse", code)
    return u, occ, guest


def balance(blocks):
    """Guest counts x[r], the blocks of position r - 1 that array r takes."""
    n = np.ascontiguousarray(blocks, dtype=np.intc)
    x = np.zeros(ARRAYS, dtype=np.intc)
    code = library().sk_model_sparse_balance(_address(n), _address(x))
    if code != 0:
        raise ModelError("sk_model_sparse_balance", code)
    return x.astype(np.int64)


def mark_guests(c, k, occ):
    occ = _bitmaps(occ, c, k)
    guest = np.zeros_like(occ)
    _call("sk_model_sparse_mark", _weight_layer(c, k), occ, guest)
    return guest


def array_blocks(c, k, occ, guest):
    """Blocks computed by each array, shape [k-group][chunk][array]."""
    occ, guest = _bitmaps(occ, c, k), _bitmaps(guest, c, k)
    counts = np.zeros((kgroups(c, k), len(chunk_bounds(c)) - 1, ARRAYS), dtype=np.intc)
    _call("sk_model_sparse_array_blocks", _weight_layer(c, k), occ, guest, counts)
    return counts.astype(np.int64)


def pass_cycles(c, k, occ, guest, group):
    occ, guest = _bitmaps(occ, c, k), _bitmaps(guest, c, k)
    layer = ctypes.byref(_weight_layer(c, k))
    return library().sk_model_sparse_pass_cycles(layer, _address(occ), _address(guest), group)


def sparse_layer(op, relu, x, stream, par, wt_addr=0):
    """Run one 3x3 layer from a sparse stream. Returns the output and the wide accumulations."""
    x = np.ascontiguousarray(x, dtype=np.int8)
    stream = np.ascontiguousarray(stream, dtype=np.uint8)
    par = np.ascontiguousarray(par, dtype=np.uint8)
    k = par.size // 16
    shape = out_shape(op, *x.shape[:2], k)
    out = np.zeros(shape, dtype=np.int8)
    acc = np.zeros(shape, dtype=np.int64)
    code = library().sk_model_sparse_layer(
        ctypes.byref(_layer(op, relu, x, k)),
        _address(x),
        wt_addr,
        _address(stream),
        stream.size,
        _address(par),
        _address(out),
        _address(acc),
    )
    if code != 0:
        raise ModelError("sk_model_sparse_layer", code)
    return out, acc
