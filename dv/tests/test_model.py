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


# ---------------------------------------------------------------------------
# Sparse weights: independent implementation of the stream format
# ---------------------------------------------------------------------------
ADDRESS_TOP = 1 << 40


def kgroup_kbs(cb):
    return max(1, min(8, 64 // cb))


def block_mask(occ, k, c):
    """Occupancy of every (k, c, p) weight, from the per-(kb, cb) bitmaps."""
    bits = (occ[:, :, None].astype(np.int64) >> np.arange(16)) & 1
    full = np.repeat(np.repeat(bits, 8, axis=0), 8, axis=1)
    return full[:k, :c].reshape(k, c, 4, 4).astype(bool)


def random_occupancy(rng, kb, cb, nonzero):
    """Exactly round(nonzero x blocks) blocks stored, at random places."""
    count = kb * cb * 16
    chosen = rng.permutation(count) < round(nonzero * count)
    bits = chosen.reshape(kb, cb, 16).astype(np.int64) << np.arange(16)
    return bits.sum(axis=2).astype(np.uint16)


def array_loads(n, x):
    return np.asarray(n) - np.roll(x, -1) + np.asarray(x)


def reference_counts(c, k, occ, guest):
    """Blocks per array for each k-group, over all its cbs."""
    cb = -(-c // 8)
    kbs = kgroup_kbs(cb)
    counts = []
    for kb0 in range(0, occ.shape[0], kbs):
        loads = np.zeros(16, dtype=np.int64)
        for entry_occ, entry_guest in zip(occ[kb0 : kb0 + kbs].flat, guest[kb0 : kb0 + kbs].flat):
            for p in range(16):
                if int(entry_occ) >> p & 1:
                    loads[(p + (int(entry_guest) >> p & 1)) % 16] += 1
        counts.append(loads)
    return np.array(counts)


def pack_reference(u, occ, guest):
    k, c = u.shape[:2]
    stream = bytearray()
    for kb in range(occ.shape[0]):
        kb_stream = bytearray()
        for cb in range(occ.shape[1]):
            kb_stream += int(occ[kb, cb]).to_bytes(2, "little")
            kb_stream += int(guest[kb, cb]).to_bytes(2, "little")
        for cb in range(occ.shape[1]):
            for p in range(16):
                if not int(occ[kb, cb]) >> p & 1:
                    continue
                for ci in range(8):
                    row = 0
                    for co in range(8):
                        kk, cc = 8 * kb + co, 8 * cb + ci
                        value = int(u[kk, cc, p // 4, p % 4]) if kk < k and cc < c else 0
                        row |= (value & 0xFFF) << (12 * co)
                    kb_stream += row.to_bytes(12, "little")
        kb_stream += bytes(-len(kb_stream) % 32)
        stream += kb_stream
    return np.frombuffer(bytes(stream), dtype=np.uint8)


class FormatError(Exception):
    pass


def parse_reference(c, k, stream, wt_addr=0):
    """Read a stream by the interface specification, section 5.4."""
    cb_count, kb_count = -(-c // 8), -(-k // 8)
    data = bytes(stream)
    u = np.zeros((k, c, 4, 4), dtype=np.int64)
    occ = np.zeros((kb_count, cb_count), dtype=np.uint16)
    guest = np.zeros_like(occ)
    start = 0
    for kb in range(kb_count):
        table = data[start : start + 4 * cb_count]
        for cb in range(cb_count):
            occ[kb, cb] = int.from_bytes(table[4 * cb : 4 * cb + 2], "little")
            guest[kb, cb] = int.from_bytes(table[4 * cb + 2 : 4 * cb + 4], "little")
            if int(guest[kb, cb]) & ~int(occ[kb, cb]):
                raise FormatError("guest_empty")
        blocks = sum(bin(int(bits)).count("1") for bits in occ[kb])
        length = -(-(4 * cb_count + 96 * blocks) // 32) * 32
        if wt_addr + start + length > ADDRESS_TOP:
            raise FormatError("past_end")
        position = start + 4 * cb_count
        for cb in range(cb_count):
            for p in range(16):
                if not int(occ[kb, cb]) >> p & 1:
                    continue
                for ci in range(8):
                    row = int.from_bytes(data[position + 12 * ci : position + 12 * ci + 12], "little")
                    for co in range(8):
                        field = row >> (12 * co) & 0xFFF
                        kk, cc = 8 * kb + co, 8 * cb + ci
                        if kk < k and cc < c:
                            u[kk, cc, p // 4, p % 4] = field - 4096 if field >= 2048 else field
                position += 96
        start += length
        if (kb + 1) % kgroup_kbs(cb_count) == 0 or kb + 1 == kb_count:
            group = kb // kgroup_kbs(cb_count)
            if reference_counts(c, k, occ, guest)[group].max() > 64:
                raise FormatError("overflow")
    return u, occ, guest


FORMAT_CODES = {
    "guest_empty": skmodel.GUEST_EMPTY,
    "overflow": skmodel.BANK_OVERFLOW,
    "past_end": skmodel.PAST_END,
}


def ring_prefix_sum(n):
    """The architecture's split, or None where it hands on more than a position holds."""
    total = sum(n)
    due = [(r + 1) * total // 16 - r * total // 16 for r in range(16)]
    walk = list(itertools.accumulate((n[r] - due[r] for r in range(15)), initial=0))
    base = -min(walk)
    x = [base + value for value in walk]
    if any(x[(r + 1) % 16] > n[r] for r in range(16)):
        return None
    return np.array(x)


def max_flow(capacity, source, sink):
    """Edmonds-Karp on a dense capacity matrix."""
    size = len(capacity)
    residual = [row[:] for row in capacity]
    total = 0
    while True:
        parent = [-1] * size
        parent[source] = source
        queue = [source]
        for node in queue:
            for other in range(size):
                if parent[other] < 0 and residual[node][other] > 0:
                    parent[other] = node
                    queue.append(other)
        if parent[sink] < 0:
            return total
        flow, node = float("inf"), sink
        while node != source:
            flow = min(flow, residual[parent[node]][node])
            node = parent[node]
        node = sink
        while node != source:
            residual[parent[node]][node] -= flow
            residual[node][parent[node]] += flow
            node = parent[node]
        total += flow


def split_feasible(n, low, high):
    """Can every array get low to high blocks? Lower bounds moved to a super source and sink."""
    # Nodes: 0 source, 1 sink, 2 + r position r, 18 + r array r, 34 and 35 super source and sink
    capacity = [[0] * 36 for _ in range(36)]
    excess = [0] * 36
    for r in range(16):
        excess[0] -= n[r]
        excess[2 + r] += n[r]
        capacity[2 + r][18 + r] = n[r]
        capacity[2 + r][18 + (r + 1) % 16] = n[r]
        capacity[18 + r][1] = high - low
        excess[18 + r] -= low
        excess[1] += low
    capacity[1][0] = sum(n)
    for node in range(34):
        if excess[node] > 0:
            capacity[34][node] = excess[node]
        else:
            capacity[node][35] = -excess[node]
    return max_flow(capacity, 34, 35) == sum(value for value in excess if value > 0)


def hall_bound(n):
    """Smallest possible largest load: position arc a..b feeds only arrays a..b+1."""
    prefix = np.concatenate(([0], np.cumsum(np.concatenate((n, n)))))
    lengths = np.arange(1, 16)
    held = prefix[np.arange(16)[:, None] + lengths] - prefix[np.arange(16)[:, None]]
    return int(max(-(-sum(n) // 16), (-(-held // (lengths + 1))).max()))


# ---------------------------------------------------------------------------
# Sparse weights: format
# ---------------------------------------------------------------------------
def test_sparse_layout_example():
    # One block at position 5 of (kb 0, cb 0): U[0][0][5] = 0x123 and
    # U[1][0][5] = -2 share bytes 4 to 6
    u = np.zeros((2, 1, 4, 4), dtype=np.int16)
    u[0, 0, 1, 1] = 0x123
    u[1, 0, 1, 1] = -2
    occ = np.array([[1 << 5]], dtype=np.uint16)
    guest = np.array([[1 << 5]], dtype=np.uint16)
    stream = skmodel.pack_sparse(u, occ, guest)
    assert stream.size == 128
    assert list(stream[:7]) == [0x20, 0x00, 0x20, 0x00, 0x23, 0xE1, 0xFF]
    assert not stream[7:].any()


SPARSE_SHAPES = [(64, 64), (13, 11), (100, 40), (300, 20), (600, 9), (8, 130)]


@pytest.mark.parametrize("seed", range(3))
@pytest.mark.parametrize("c, k", SPARSE_SHAPES)
def test_sparse_round_trip(c, k, seed):
    rng = np.random.default_rng(1000 * seed + c + k)
    cb, kb = -(-c // 8), -(-k // 8)
    u = rng.integers(-2048, 2048, size=(k, c, 4, 4), dtype=np.int16)
    u[0, 0] = -2048
    u[-1, -1] = 2047
    occ = random_occupancy(rng, kb, cb, 0.4)

    # Balanced marks, then random marks that stay within the banks
    marks = [skmodel.mark_guests(c, k, occ)]
    random_marks = occ & rng.integers(0, 1 << 16, size=occ.shape, dtype=np.uint16)
    if reference_counts(c, k, occ, random_marks).max() <= 64:
        marks.append(random_marks)

    expected_u = np.where(block_mask(occ, k, c), u, 0)
    for guest in marks:
        stream = skmodel.pack_sparse(u, occ, guest)
        blocks = np.unpackbits(occ.view(np.uint8), axis=None).reshape(kb, -1).sum(axis=1)
        assert stream.size == sum(-(-(4 * cb + 96 * int(count)) // 32) * 32 for count in blocks)
        assert stream.size == skmodel.sparse_bytes(c, k, occ)
        np.testing.assert_array_equal(stream, pack_reference(u, occ, guest))

        parsed, parsed_occ, parsed_guest = skmodel.parse_sparse(c, k, stream)
        np.testing.assert_array_equal(parsed, expected_u)
        np.testing.assert_array_equal(parsed_occ, occ)
        np.testing.assert_array_equal(parsed_guest, guest)

        reference = parse_reference(c, k, stream)
        np.testing.assert_array_equal(reference[0], expected_u)
        np.testing.assert_array_equal(reference[1], occ)
        np.testing.assert_array_equal(reference[2], guest)

    # About 60% of the blocks are zero
    assert abs(np.mean(block_mask(occ, kb * 8, cb * 8)) - 0.4) < 0.01


def sparse_stream_fails(c, k, stream, name, wt_addr=0):
    with pytest.raises(FormatError, match=name):
        parse_reference(c, k, stream, wt_addr)
    with pytest.raises(skmodel.ModelError) as error:
        skmodel.parse_sparse(c, k, stream, wt_addr)
    assert error.value.code == FORMAT_CODES[name]


def test_sparse_guest_on_empty_position():
    rng = np.random.default_rng(31)
    c, k = 20, 12
    u = rng.integers(-2048, 2048, size=(k, c, 4, 4), dtype=np.int16)
    occ = random_occupancy(rng, 2, 3, 0.5)
    guest = skmodel.mark_guests(c, k, occ)
    skmodel.parse_sparse(c, k, skmodel.pack_sparse(u, occ, guest))

    # One mark on an empty position of the last entry
    bad = guest.copy()
    empty = int(np.flatnonzero([not int(occ[1, 2]) >> p & 1 for p in range(16)])[0])
    bad[1, 2] |= 1 << empty
    stream = skmodel.pack_sparse(u, occ, bad)
    sparse_stream_fails(c, k, stream, "guest_empty")

    x = rng.integers(-128, 128, size=(5, 6, c), dtype=np.int8)
    par = skmodel.pack_params(np.zeros(k), np.ones(k), np.zeros(k))
    with pytest.raises(skmodel.ModelError) as error:
        skmodel.sparse_layer(skmodel.OP_3X3_PAD1, 0, x, stream, par)
    assert error.value.code == skmodel.GUEST_EMPTY


def test_sparse_bank_overflow():
    # C = 64 and K = 72: the first k-group of 8 kbs fills every bank exactly
    c, k = 64, 72
    u = np.ones((k, c, 4, 4), dtype=np.int16)
    occ = np.full((9, 8), 0xFFFF, dtype=np.uint16)
    guest = np.zeros_like(occ)
    skmodel.parse_sparse(c, k, skmodel.pack_sparse(u, occ, guest))
    assert skmodel.array_blocks(c, k, occ, guest)[0].max() == 64

    # One guest makes 65 blocks for array 4
    guest[3, 5] = 1 << 3
    sparse_stream_fails(c, k, skmodel.pack_sparse(u, occ, guest), "overflow")

    # One home block fewer for array 4 fits again
    occ[3, 6] &= ~np.uint16(1 << 4)
    skmodel.parse_sparse(c, k, skmodel.pack_sparse(u, occ, guest))
    assert skmodel.array_blocks(c, k, occ, guest)[0, 0, 3:5].tolist() == [63, 64]

    # Overflow in the second k-group alone (kb 8, one kb)
    occ = np.full((9, 8), 0xFFFF, dtype=np.uint16)
    guest = np.zeros_like(occ)
    guest[8] = 0xFFFF
    skmodel.parse_sparse(c, k, skmodel.pack_sparse(u, occ, guest))
    assert skmodel.array_blocks(c, k, occ, guest)[1, 0].max() == 8

    # Dense weights with C above 512 do not fit
    c, k = 520, 8
    u = np.zeros((k, c, 4, 4), dtype=np.int16)
    occ = np.full((1, 65), 0xFFFF, dtype=np.uint16)
    sparse_stream_fails(c, k, skmodel.pack_sparse(u, occ, np.zeros_like(occ)), "overflow")
    occ[0, 64] = 0
    skmodel.parse_sparse(c, k, skmodel.pack_sparse(u, occ, np.zeros_like(occ)))


def test_sparse_past_end():
    rng = np.random.default_rng(47)
    c, k = 24, 20
    u = rng.integers(-2048, 2048, size=(k, c, 4, 4), dtype=np.int16)
    occ = random_occupancy(rng, 3, 3, 0.4)
    stream = skmodel.pack_sparse(u, occ, skmodel.mark_guests(c, k, occ))

    # The last stream may end exactly at 2^40
    top = ADDRESS_TOP - stream.size
    skmodel.parse_sparse(c, k, stream, top)
    parse_reference(c, k, stream, top)
    sparse_stream_fails(c, k, stream, "past_end", top + 32)
    sparse_stream_fails(c, k, stream, "past_end", ADDRESS_TOP - 32)


def test_sparse_short_stream():
    c, k = 16, 8
    occ = np.full((1, 2), 0x00FF, dtype=np.uint16)
    stream = skmodel.pack_sparse(np.zeros((k, c, 4, 4)), occ, np.zeros_like(occ))
    for size in (0, 7, stream.size - 32):
        with pytest.raises(skmodel.ModelError) as error:
            skmodel.parse_sparse(c, k, stream[:size])
        assert error.value.code == skmodel.BAD_SIZE


def test_sparse_wide_weights_rejected():
    u = np.zeros((8, 8, 4, 4), dtype=np.int16)
    u[7, 7, 3, 3] = -2049
    occ = np.zeros((1, 1), dtype=np.uint16)
    with pytest.raises(skmodel.ModelError) as error:
        skmodel.pack_sparse(u, occ, occ)
    assert error.value.code == skmodel.BAD_WEIGHT


# ---------------------------------------------------------------------------
# Sparse weights: guest balancing
# ---------------------------------------------------------------------------
def check_split(n, x):
    n, x = np.asarray(n), np.asarray(x)
    loads = array_loads(n, x)
    assert (x >= 0).all() and (np.roll(x, -1) <= n).all()
    assert loads.sum() == n.sum()
    assert loads.max() == hall_bound(list(n))
    return loads


def balance_cases():
    rng = np.random.default_rng(64)
    cases = [list(rng.binomial(64, 0.4, 16)) for _ in range(200)]
    cases += [list(rng.integers(0, 65, 16)) for _ in range(100)]
    for _ in range(100):
        n = rng.binomial(64, rng.uniform(0.1, 0.9), 16)
        n[rng.random(16) < 0.2] = 0
        n[rng.random(16) < 0.2] = 64
        cases.append(list(n))
    cases += [[0] * 16, [64] * 16, [1] + [0] * 15, [0] * 15 + [7]]
    cases += [[64 if r == p else 0 for r in range(16)] for p in (0, 9, 15)]
    cases += [[64] * 8 + [0] * 8, [64, 0] * 8, [0, 0, 64] + [10] * 13]
    return cases


def test_balance_within_one():
    ring_used = within = 0
    for n in balance_cases():
        x = skmodel.balance(n)
        loads = check_split(n, x)
        ring = ring_prefix_sum(n)
        if ring is not None:
            ring_used += 1
            np.testing.assert_array_equal(x, ring)

        # Within one wherever a flow says it can be done, else the fullest
        # smallest load under the smallest largest one
        mean = sum(n) // 16
        if split_feasible(n, mean, -(-sum(n) // 16)):
            within += 1
            assert set(loads) <= {mean, -(-sum(n) // 16)}, n
        else:
            assert ring is None
            assert split_feasible(n, loads.min(), loads.max())
            assert not split_feasible(n, loads.min() + 1, loads.max())
    assert ring_used >= 200 and within >= 200


def test_balance_one_position():
    # All blocks of position p can go only to arrays p and p + 1
    for p in (0, 6, 15):
        n = [0] * 16
        n[p] = 63
        loads = check_split(n, skmodel.balance(n))
        assert loads[p] == 32 and loads[(p + 1) % 16] == 31 and loads.sum() == 63


def test_balance_random_masks_target():
    # The sparse target layer: 64 blocks per position, 410 stored at random
    c, k = 64, 64
    for seed in range(8):
        rng = np.random.default_rng(500 + seed)
        chosen = rng.permutation(8 * 8 * 16) < 410
        bits = chosen.reshape(8, 8, 16).astype(np.int64) << np.arange(16)
        occ = bits.sum(axis=2).astype(np.uint16)
        guest = skmodel.mark_guests(c, k, occ)
        counts = skmodel.array_blocks(c, k, occ, guest)
        assert counts.shape == (1, 1, 16)
        assert sorted(set(counts.reshape(-1))) == [25, 26]
        np.testing.assert_array_equal(counts[0], reference_counts(c, k, occ, guest)[:1])
        assert skmodel.pass_cycles(c, k, occ, guest, 0) == 104
        assert (guest & ~occ).max() == 0

        # Without guests the fullest position sets the pass
        plain = np.zeros_like(occ)
        assert skmodel.pass_cycles(c, k, occ, plain, 0) == 4 * skmodel.array_blocks(c, k, occ, plain).max()
        assert skmodel.pass_cycles(c, k, occ, plain, 0) > 104


@pytest.mark.parametrize("c, k", [(100, 40), (300, 20), (13, 30)])
def test_balance_every_chunk(c, k):
    rng = np.random.default_rng(c * k)
    cb, kb = -(-c // 8), -(-k // 8)
    occ = random_occupancy(rng, kb, cb, 0.4)
    guest = skmodel.mark_guests(c, k, occ)
    bounds = skmodel.chunk_bounds(c)
    counts = skmodel.array_blocks(c, k, occ, guest)
    kbs = kgroup_kbs(cb)
    assert counts.shape == (-(-kb // kbs), len(bounds) - 1, 16)
    for group in range(counts.shape[0]):
        for chunk in range(counts.shape[1]):
            entries = occ[group * kbs : (group + 1) * kbs, bounds[chunk] : bounds[chunk + 1]]
            n = [sum(int(bits) >> p & 1 for bits in entries.flat) for p in range(16)]
            assert counts[group, chunk].sum() == sum(n)
            assert counts[group, chunk].max() == hall_bound(n)
        expected = 4 * counts[group].max(axis=1).sum()
        assert skmodel.pass_cycles(c, k, occ, guest, group) == expected
    np.testing.assert_array_equal(counts.sum(axis=1), reference_counts(c, k, occ, guest))

    # Chunks of one pass differ by at most one cb
    sizes = np.diff(bounds)
    assert bounds[0] == 0 and bounds[-1] == cb and sizes.max() - sizes.min() <= 1


# ---------------------------------------------------------------------------
# Sparse weights: layer
# ---------------------------------------------------------------------------
@pytest.mark.parametrize("name", CASES_3X3)
def test_sparse_dense_weights_equal_dense(name):
    data = case_data(name)
    c, k = data["c"], data["k"]
    cb, kb = -(-c // 8), -(-k // 8)
    u = skmodel.weight_transform(data["g"])
    np.testing.assert_array_equal(skmodel.transform_weights(c, k, skmodel.pack_weights(data["g"])), u)
    direct = skmodel.direct(data["op"], data["x"], skmodel.pack_weights(data["g"]), k)
    par = skmodel.pack_params(data["bias"], data["mult"], data["shift"])

    rng = np.random.default_rng(data["seed"])
    occ = np.full((kb, cb), 0xFFFF, dtype=np.uint16)
    marks = {
        "none": np.zeros_like(occ),
        "balanced": skmodel.mark_guests(c, k, occ),
        "random": rng.integers(0, 1 << 16, size=occ.shape, dtype=np.uint16),
    }
    fitted = 0
    for kind, guest in marks.items():
        stream = skmodel.pack_sparse(u, occ, guest)
        if reference_counts(c, k, occ, guest).max() > 64:
            with pytest.raises(skmodel.ModelError) as error:
                skmodel.sparse_layer(data["op"], data["relu"], data["x"], stream, par)
            assert error.value.code == skmodel.BANK_OVERFLOW, kind
            continue
        out, acc = skmodel.sparse_layer(data["op"], data["relu"], data["x"], stream, par)
        np.testing.assert_array_equal(acc, data["acc"])
        np.testing.assert_array_equal(acc, direct)
        np.testing.assert_array_equal(out, data["out"])
        fitted += 1

    # Every dense weight set with C up to 512 fits without guests
    assert fitted >= (2 if c <= 512 else 0)


SPARSE_LAYERS = [
    (skmodel.OP_3X3_PAD1, 5, 7, 13, 11),
    (skmodel.OP_3X3_PAD0, 6, 5, 20, 9),
    (skmodel.OP_3X3_PAD1, 1, 4, 8, 16),
    (skmodel.OP_3X3_PAD0, 7, 3, 70, 3),
    (skmodel.OP_3X3_PAD1, 3, 3, 1, 1),
]


@pytest.mark.parametrize("op, h, w, c, k", SPARSE_LAYERS)
def test_sparse_layer_against_numpy(op, h, w, c, k):
    rng = np.random.default_rng(h * w * c * k + op)
    cb, kb = -(-c // 8), -(-k // 8)
    x = rng.integers(-128, 128, size=(h, w, c), dtype=np.int8)
    u = rng.integers(-2048, 2048, size=(k, c, 4, 4), dtype=np.int16)
    occ = random_occupancy(rng, kb, cb, 0.4)
    guest = skmodel.mark_guests(c, k, occ)
    stream = skmodel.pack_sparse(u, occ, guest)
    bias = rng.integers(INT32_MIN, INT32_MAX, size=k, endpoint=True)
    mult = rng.integers(-(2**20), 2**20, size=k)
    shift = rng.integers(10, 40, size=k)
    par = skmodel.pack_params(bias, mult, shift)

    for relu in (0, 1):
        out, acc = skmodel.sparse_layer(op, relu, x, stream, par, wt_addr=0x3F_0000_0000)
        weights = parse_reference(c, k, stream)[0]
        expected = winograd_reference(op, x, weights)
        np.testing.assert_array_equal(acc, expected)
        np.testing.assert_array_equal(out, requant_all(expected, bias, mult, shift, relu))

    # Removing the marks changes no result
    plain = skmodel.pack_sparse(u, occ, np.zeros_like(occ))
    np.testing.assert_array_equal(skmodel.sparse_layer(op, 1, x, plain, par)[1], acc)


def test_balance_target_rates(capsys):
    # How often random target masks defeat the ring prefix sum and the split
    # into 25 or 26; printed for the interface specification, section 5.4
    rng = np.random.default_rng(2026)
    masks = 2000
    invalid = uneven = 0
    for _ in range(masks):
        n = list((rng.permutation(1024) < 410).reshape(64, 16).sum(axis=0))
        loads = array_loads(n, skmodel.balance(n))
        assert loads.max() == hall_bound(n)
        invalid += ring_prefix_sum(n) is None
        uneven += loads.max() > 26
    with capsys.disabled():
        print(f"\nsparse target masks: {masks}, ring prefix sum invalid {invalid}, largest count above 26 {uneven}")


@pytest.mark.parametrize("lanes", [1, 8])
def test_sparse_lane_sum_bound(lanes):
    # Every input -128 gives V = -512 at position 5 of every tile, and U =
    # -2,048 there makes each product +2^20. Position 5 of all 256 cbs
    # needs 256 blocks on arrays 5 and 6 and breaks the 64-block limit, so
    # the largest legal lane sum is 128 blocks x 8 channels x 2^20 = 2^30.
    c, k = 2048, 8
    u = np.zeros((k, c, 4, 4), dtype=np.int16)
    u[:lanes, :, 1, 1] = -2048
    occ = np.full((1, 256), 1 << 5, dtype=np.uint16)
    guest = np.zeros_like(occ)
    guest[0, 1::2] = 1 << 5
    sparse_stream_fails(c, k, skmodel.pack_sparse(u, occ, guest), "overflow")

    occ[0, 128:] = 0
    guest[0, 128:] = 0
    assert skmodel.array_blocks(c, k, occ, guest)[0].sum(axis=0)[5:7].tolist() == [64, 64]
    x = np.full((4, 4, c), -128, dtype=np.int8)
    par = skmodel.pack_params(np.zeros(k), np.ones(k), np.zeros(k))
    acc = skmodel.sparse_layer(skmodel.OP_3X3_PAD1, 0, x, skmodel.pack_sparse(u, occ, guest), par)[1]
    assert (acc[:, :, :lanes] == 2**30 // 4).all()
    assert (acc[:, :, lanes:] == 0).all()
