# ---------------------------------------------------------------------------
# test_model.py : reference model against onnxruntime and Python
# ---------------------------------------------------------------------------
import functools
import itertools
import json
import sys
from pathlib import Path

import numpy as np
import onnx
import onnxruntime
import pytest
from onnx import TensorProto, helper

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import skmodel  # noqa: E402

CASES = {path.stem: path for path in sorted((Path(__file__).parent / "cases").glob("*.json"))}
CASES_3X3 = [name for name, path in CASES.items() if json.loads(path.read_text())["op"] == "3x3"]

INT32_MIN = -(2**31)
INT32_MAX = 2**31 - 1

BT = np.array([[1, 0, -1, 0], [0, 1, 1, 0], [0, -1, 1, 0], [0, 1, 0, -1]], dtype=np.int64)
AT = np.array([[1, 1, 1, 0], [0, 1, -1, -1]], dtype=np.int64)


# ---------------------------------------------------------------------------
# Case data
# ---------------------------------------------------------------------------
@functools.lru_cache(maxsize=None)
def case_data(name):
    case = json.loads(CASES[name].read_text())
    if case["op"] == "3x3":
        op, taps = case["pad"], 3
    else:
        assert case["op"] == "1x1" and case["pad"] == 0
        op, taps = skmodel.OP_1X1, 1
    h, w, c, k = case["h"], case["w"], case["c"], case["k"]

    # Extreme fill uses only -128 and 127, so V and U reach their widest values
    rng = np.random.default_rng(case["seed"])
    if case.get("fill") == "extreme":
        x = rng.choice(np.array([-128, 127], dtype=np.int8), size=(h, w, c))
        g = rng.choice(np.array([-128, 127], dtype=np.int8), size=(k, c, taps, taps))
    elif case.get("fill") == "lowest":
        # Every input -128 against all -128 and all 127 filters: the largest
        # accumulations of either sign
        x = np.full((h, w, c), -128, dtype=np.int8)
        g = np.empty((k, c, taps, taps), dtype=np.int8)
        g[0::2] = -128
        g[1::2] = 127
    else:
        x = rng.integers(-128, 128, size=(h, w, c), dtype=np.int8)
        g = rng.integers(-128, 128, size=(k, c, taps, taps), dtype=np.int8)
    bias = rng.integers(-(2**16), 2**16, size=k)
    mult = rng.integers(-(2**16), 2**16, size=k)
    shift = rng.integers(16, 29, size=k)

    par = skmodel.pack_params(bias, mult, shift)
    out, acc = skmodel.layer(op, case["relu"], x, skmodel.pack_weights(g), par)
    return dict(case, op=op, x=x, g=g, bias=bias, mult=mult, shift=shift, out=out, acc=acc)


# ---------------------------------------------------------------------------
# Independent implementations
# ---------------------------------------------------------------------------
def onnx_acc(op, x, g):
    """int32 accumulations of ConvInteger in NHWC, zero points 0."""
    pad = 1 if op == skmodel.OP_3X3_PAD1 else 0
    h, w, c = x.shape
    ho, wo, k = skmodel.out_shape(op, h, w, g.shape[0])
    node = helper.make_node("ConvInteger", ["x", "w", "x_zero", "w_zero"], ["y"], pads=[pad] * 4)
    graph = helper.make_graph(
        [node],
        "conv",
        [
            helper.make_tensor_value_info("x", TensorProto.INT8, [1, c, h, w]),
            helper.make_tensor_value_info("w", TensorProto.INT8, list(g.shape)),
        ],
        [helper.make_tensor_value_info("y", TensorProto.INT32, [1, k, ho, wo])],
        initializer=[
            helper.make_tensor("x_zero", TensorProto.INT8, [], [0]),
            helper.make_tensor("w_zero", TensorProto.INT8, [], [0]),
        ],
    )
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 10)])
    model.ir_version = 7
    onnx.checker.check_model(model)

    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 2
    session = onnxruntime.InferenceSession(
        model.SerializeToString(), options, providers=["CPUExecutionProvider"]
    )
    (y,) = session.run(None, {"x": x.transpose(2, 0, 1)[None], "w": g})
    return y[0].transpose(1, 2, 0)


def requant_reference(acc, bias, mult, shift, relu):
    t = min(max(acc + bias, INT32_MIN), INT32_MAX)
    p = t * mult
    q = p if shift == 0 else (p + (1 << (shift - 1))) >> shift
    if relu:
        q = max(q, 0)
    return min(max(q, -128), 127)


def winograd_reference(op, x, u):
    """Winograd-domain convolution with M wrapped modulo 2^32."""
    pad = 1 if op == skmodel.OP_3X3_PAD1 else 0
    h, w, c = x.shape
    ho, wo, k = skmodel.out_shape(op, h, w, u.shape[0])
    rows, cols = -(-ho // 2), -(-wo // 2)
    padded = np.zeros((2 * rows + 2, 2 * cols + 2, c), dtype=np.int64)
    padded[pad : pad + h, pad : pad + w] = x[: 2 * rows + 2 - pad, : 2 * cols + 2 - pad]

    ys = 2 * np.arange(rows)[:, None] + np.arange(4)
    xs = 2 * np.arange(cols)[:, None] + np.arange(4)
    patches = padded[ys[:, None, :, None], xs[None, :, None, :]]
    v = np.einsum("ia,yxabc,jb->yxcij", BT, patches, BT)
    m = np.einsum("kcij,yxcij->yxkij", u.astype(np.int64), v)
    m = (m + 2**31) % 2**32 - 2**31
    y = np.einsum("pi,yxkij,qj->yxkpq", AT, m, AT)
    acc = (y + 2) >> 2
    return acc.transpose(0, 3, 1, 4, 2).reshape(2 * rows, 2 * cols, k)[:ho, :wo]


def requant_all(acc, bias, mult, shift, relu):
    k = acc.shape[-1]
    flat = [
        requant_reference(int(value), int(bias[i % k]), int(mult[i % k]), int(shift[i % k]), relu)
        for i, value in enumerate(acc.reshape(-1))
    ]
    return np.array(flat, dtype=np.int8).reshape(acc.shape)


# ---------------------------------------------------------------------------
# Convolution
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("name", CASES)
def test_acc_matches_onnxruntime(name):
    data = case_data(name)
    expected = onnx_acc(data["op"], data["x"], data["g"])
    assert data["acc"].shape == skmodel.out_shape(data["op"], data["h"], data["w"], data["k"])
    np.testing.assert_array_equal(data["acc"], expected)


@pytest.mark.parametrize("seed", range(12))
def test_pointwise_random_matches_onnxruntime(seed):
    # Random 1x1 layers: H and W from 1, C across every region shape of a 1x1
    # layer up to 2,048 and mostly not a multiple of 8, K past one k-group
    rng = np.random.default_rng(7000 + seed)
    h, w = (int(size) for size in rng.integers(1, 20, size=2))
    c_top = [16, 32, 64, 128, 256][seed % 5] * 8
    c = int(rng.integers(c_top // 2 + 1, c_top + 1))
    k = int(rng.integers(1, 150))
    x = rng.integers(-128, 128, size=(h, w, c), dtype=np.int8)
    g = rng.integers(-128, 128, size=(k, c, 1, 1), dtype=np.int8)
    if seed % 4 == 3:
        x[:] = -128
        g[: k // 2] = -128
        g[k // 2 :] = 127
    par = skmodel.pack_params(np.zeros(k), np.ones(k), np.zeros(k))
    _, acc = skmodel.layer(skmodel.OP_1X1, 0, x, skmodel.pack_weights(g), par)
    np.testing.assert_array_equal(acc, onnx_acc(skmodel.OP_1X1, x, g))


@pytest.mark.parametrize("name", CASES_3X3)
def test_winograd_equals_direct(name):
    data = case_data(name)
    direct = skmodel.direct(data["op"], data["x"], skmodel.pack_weights(data["g"]), data["k"])
    np.testing.assert_array_equal(data["acc"], direct)

    u = skmodel.weight_transform(data["g"])
    assert np.abs(u).max() <= 1152
    np.testing.assert_array_equal(skmodel.winograd_acc(data["op"], data["x"], u), direct)


@pytest.mark.parametrize("op", [skmodel.OP_3X3_PAD0, skmodel.OP_3X3_PAD1])
def test_winograd_acc_full_range(op):
    rng = np.random.default_rng(20 + op)
    x = rng.integers(-128, 128, size=(7, 6, 19), dtype=np.int8)
    u = rng.integers(-2048, 2048, size=(5, 19, 4, 4), dtype=np.int16)
    u[0] = -2048
    u[1] = 2047
    np.testing.assert_array_equal(skmodel.winograd_acc(op, x, u), winograd_reference(op, x, u))


def test_winograd_acc_wraps():
    # V(1,1) = -512 in every channel meets U = -2048, so M(1,1) reaches 2^31.
    # It is the only nonzero M, and the wrap turns every output from 2^29 to -2^29
    x = np.full((4, 4, 2048), -128, dtype=np.int8)
    u = np.full((1, 2048, 4, 4), -2048, dtype=np.int16)
    expected = winograd_reference(skmodel.OP_3X3_PAD0, x, u)
    np.testing.assert_array_equal(skmodel.winograd_acc(skmodel.OP_3X3_PAD0, x, u), expected)
    assert (expected < 0).all()


def test_winograd_acc_rejects_wide_weights():
    x = np.zeros((4, 4, 3), dtype=np.int8)
    u = np.zeros((2, 3, 4, 4), dtype=np.int16)
    u[1, 2, 3, 3] = 2048
    with pytest.raises(skmodel.ModelError):
        skmodel.winograd_acc(skmodel.OP_3X3_PAD1, x, u)


def test_weight_packing():
    rng = np.random.default_rng(5)
    k, c = 11, 13
    cb = -(-c // 8)
    g = rng.integers(-128, 128, size=(k, c, 3, 3), dtype=np.int8)
    packed = skmodel.pack_weights(g)
    assert packed.size == 2 * cb * 576
    for kk, cc, r, s in itertools.product(range(k), range(c), range(3), range(3)):
        address = ((kk // 8) * cb + cc // 8) * 576 + (cc % 8) * 72 + (kk % 8) * 9 + r * 3 + s
        assert packed[address] == g[kk, cc, r, s]
    assert np.count_nonzero(packed) == np.count_nonzero(g)

    pointwise = g[:, :, 1, 1]
    packed = skmodel.pack_weights(pointwise)
    assert packed.size == 2 * cb * 64
    for kk, cc in itertools.product(range(k), range(c)):
        assert packed[((kk // 8) * cb + cc // 8) * 64 + (cc % 8) * 8 + kk % 8] == pointwise[kk, cc]


@pytest.mark.parametrize(
    "op, h, w, c, k, relu",
    [
        (3, 5, 5, 8, 8, 0),
        (0, 2, 5, 8, 8, 0),
        (0, 5, 2, 8, 8, 0),
        (1, 0, 5, 8, 8, 0),
        (1, 4097, 1, 8, 8, 0),
        (1, 5, 5, 0, 8, 0),
        (1, 5, 5, 2049, 8, 0),
        (2, 5, 5, 8, 0, 0),
        (2, 5, 5, 8, 4097, 0),
        (1, 5, 5, 8, 8, 2),
    ],
)
def test_bad_layer_rejected(op, h, w, c, k, relu):
    assert skmodel.check(op, relu, h, w, c, k) != 0
    assert skmodel.check(op % 3, 0, 5, 5, 8, 8) == 0


# ---------------------------------------------------------------------------
# Requantization
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("name", CASES)
def test_requant_on_case(name):
    data = case_data(name)
    expected = requant_all(data["acc"], data["bias"], data["mult"], data["shift"], data["relu"])
    np.testing.assert_array_equal(data["out"], expected)


def test_requant_extremes():
    accs = [0, 1, -1, 2, -2, INT32_MAX, INT32_MIN, 2**33 + 5, -(2**33) - 5, 2**35 - 1, -(2**35)]
    biases = [0, 1, -1, INT32_MAX, INT32_MIN]
    mults = [0, 1, -1, 3, -3, INT32_MAX, INT32_MIN]
    shifts = [0, 1, 2, 31, 32, 62, 63]
    seen = set()
    for case in itertools.product(accs, biases, mults, shifts, [0, 1]):
        expected = requant_reference(*case)
        assert skmodel.requant(*case) == expected, case
        seen.add(expected)

    # Both saturation limits, zero and values in between must all occur
    assert {-128, 127, 0, 1, -1} <= seen

    # p = 2^62 and shift 63 rounds up to exactly 1
    assert skmodel.requant(INT32_MIN, 0, INT32_MIN, 63, 0) == 1


def test_requant_random():
    rng = np.random.default_rng(72)
    count = 20000
    accs = rng.integers(-(2**34), 2**34, size=count)
    accs[: count // 2] >>= rng.integers(0, 34, size=count // 2)
    biases = rng.integers(INT32_MIN, INT32_MAX, size=count, endpoint=True)
    mults = rng.integers(INT32_MIN, INT32_MAX, size=count, endpoint=True)
    shifts = rng.integers(0, 64, size=count)
    relus = rng.integers(0, 2, size=count)
    inside = 0
    columns = (accs, biases, mults, shifts, relus)
    for case in zip(*(column.tolist() for column in columns)):
        expected = requant_reference(*case)
        assert skmodel.requant(*case) == expected, case
        inside += -128 < expected < 127
    assert inside > count // 100


def test_requant_parameter_table():
    # One channel per extreme set, read back through the DRAM parameter format
    extremes = [
        (0, 1, 0),
        (INT32_MAX, 1, 0),
        (INT32_MIN, 1, 0),
        (0, -1, 0),
        (0, INT32_MIN, 63),
        (0, INT32_MAX, 63),
        (12345, -(2**20), 13),
        (-(2**30), 2**30, 62),
        (7, INT32_MAX, 31),
        (-7, INT32_MIN, 32),
        (0, 3, 1),
        (INT32_MAX, INT32_MAX, 40),
        (INT32_MIN, INT32_MIN, 61),
    ]
    bias, mult, shift = (np.array(column, dtype=np.int64) for column in zip(*extremes))
    k = len(extremes)
    rng = np.random.default_rng(99)
    x = rng.integers(-128, 128, size=(3, 4, 21), dtype=np.int8)
    g = rng.integers(-128, 128, size=(k, 21, 1, 1), dtype=np.int8)

    # Bits 7:6 of the shift byte and bytes 9 to 15 are ignored
    table = skmodel.pack_params(bias, mult, shift).reshape(k, 16)
    table[:, 8] |= rng.integers(0, 4, size=k, dtype=np.uint8) << 6
    table[:, 9:] = rng.integers(0, 256, size=(k, 7), dtype=np.uint8)
    par = table.reshape(-1)

    for relu in (0, 1):
        out, acc = skmodel.layer(skmodel.OP_1X1, relu, x, skmodel.pack_weights(g), par)
        expected = requant_all(acc, bias, mult, shift, relu)
        np.testing.assert_array_equal(out, expected)
        assert out.max() == 127 and out.min() == (0 if relu else -128)

        wide = rng.integers(-(2**34), 2**34, size=acc.shape)
        expected = requant_all(wide, bias, mult, shift, relu)
        out = skmodel.postproc(skmodel.OP_1X1, relu, 3, 4, wide, par)
        np.testing.assert_array_equal(out, expected)
