"""SPARSE layers against plain loops, the dense modes, the accumulator bound and the descriptor checks"""
import copy
import itertools

import numpy as np
import pytest

import gen_case
import layer
import scalar_sparse
import sparse
import spec
from descriptor import Descriptor

G2 = np.array([[2, 0, 0], [1, 1, 1], [1, -1, 1], [0, 0, 2]], dtype=np.int64)
BT = np.array([[1, 0, -1, 0], [0, 1, 1, 0], [0, -1, 1, 0], [0, 1, 0, -1]], dtype=np.int64)
AT = np.array([[1, 1, 1, 0], [0, 1, -1, -1]], dtype=np.int64)


def records(table):
    data = bytearray()
    for bias, mult, shift in table:
        data += np.array([bias, mult], dtype="<i4").tobytes() + bytes([shift]) + bytes(7)
    return bytes(data)


def sparse_layer(in_w, in_h, in_c, out_c, pad=1, zp_in=0, **fields):
    desc = Descriptor(mode=spec.MODE_F2, sparse=1, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c, pad=pad, zp_in=zp_in)
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


def random_sets(rng, desc, odd_selects=0):
    shape = (desc.ob, desc.input_pairs, 16, 8, 8)
    values = rng.integers(-2048, 2048, size=shape)
    selects = rng.integers(0, 2, size=shape)
    if desc.ib % 2:
        selects[:, -1] = odd_selects
    return values, selects


def informative_params(rng, desc, x, raw, shift_table=None):
    """Records that spread the outputs over the INT8 range, from the size of the layer's sums."""
    acc, wsum = sparse.layer_acc(desc, x, raw)
    centred = acc - 4 * desc.zp_in * wsum[:, None, None]
    table = []
    for channel in range(desc.ob * 8):
        peak = int(np.abs(centred[channel]).max()) // 4 + 1 if channel < desc.out_c else 1
        mult = int(rng.integers(1 << 29, 1 << 31))
        shift = max(0, min(63, int(np.floor(np.log2(peak * mult / 90.0)))))
        # Odd channels keep their spread, even ones take the shifts of the table
        if shift_table and channel % 2 == 0:
            shift = shift_table[channel // 2 % len(shift_table)]
            mult = max(1, min((1 << 31) - 1, int(90 * 2.0**shift / peak)))
        table.append((int(rng.integers(-peak // 4 - 1, peak // 4 + 2)), -mult if channel % 3 == 1 else mult, shift))
    return records(table), table


def plain_loops(desc, x, raw, table, res=None):
    """The output [OUT_C][y][x] of the plain-loop SPARSE layer on the same operands."""
    sets = scalar_sparse.sets_of(raw, desc.input_pairs)
    residual = (lambda o, y, xx: int(res[o, y, xx])) if res is not None else None
    return np.array(scalar_sparse.layer(desc, lambda c, y, xx: int(x[c, y, xx]), sets, table.__getitem__, residual))


# Small layers: partial tiles, padding of a nonzero zero point, channel counts that are not multiples of 8, odd IB
PLAIN_LAYERS = [
    dict(in_w=5, in_h=4, in_c=3, out_c=8, zp_in=-77),
    dict(in_w=7, in_h=5, in_c=20, out_c=10, zp_in=13, act=spec.ACT_RELU),
    dict(in_w=4, in_h=6, in_c=40, out_c=9, pad=0, zp_in=-128, odd_selects=1),
    dict(in_w=1, in_h=3, in_c=12, out_c=8, zp_in=100, act=spec.ACT_RELU6, relu6_max=40),
    dict(in_w=6, in_h=3, in_c=9, out_c=17, zp_in=-5, act=spec.ACT_LEAKY, leaky_mult=9000, leaky_shift=15, res=1),
    dict(in_w=8, in_h=6, in_c=16, out_c=8, zp_in=3, pool=spec.POOL_MAX),
    dict(in_w=6, in_h=6, in_c=24, out_c=8, pad=0, zp_in=-1, pool=spec.POOL_AVG, odd_selects=1),
]


@pytest.mark.parametrize("number", range(len(PLAIN_LAYERS)))
def test_model_matches_plain_loops(number):
    rng = np.random.default_rng(100 + number)
    fields = dict(PLAIN_LAYERS[number])
    odd_selects = fields.pop("odd_selects", 0)
    desc = sparse_layer(**fields)
    desc.zp_out = int(rng.integers(-10, 11))
    values, selects = random_sets(rng, desc, odd_selects)
    raw = sparse.pack_sets(values, selects)

    # Lanes at or beyond IN_C hold random bytes, which the layer must ignore
    x = rng.integers(-128, 128, size=(desc.ib * 8, desc.in_h, desc.in_w))
    res = None
    if desc.res:
        res = rng.integers(-128, 128, size=(desc.ob * 8, desc.out_h, desc.out_w))
        desc.zp_res, desc.res_mult, desc.res_shift = 4, -(1 << 20), 22
    params, table = informative_params(rng, desc, x, raw)
    print(f"layer {number}: {desc.in_w}x{desc.in_h}x{desc.in_c} -> {desc.out_c}, NP {desc.input_pairs}")

    model = layer.run_layer(desc, x, raw, params, res)[: desc.out_c]
    expected = plain_loops(desc, x, raw, table, res)
    assert np.array_equal(model, expected)
    assert len(np.unique(expected)) > min(10, expected.size // 8)


def test_set_layout_by_hand():
    """One value and one select bit, placed by the byte rules of the set layout."""
    values = np.zeros((16, 8, 8), dtype=np.int64)
    selects = np.zeros((16, 8, 8), dtype=np.int64)
    values[3, 2, 5] = -1
    values[0, 0, 1] = 0x7FF
    selects[3, 2, 5] = 1
    data = sparse.pack_set(values, selects)
    expected = bytearray(1664)
    bit = 3 * 64 + 2 * 8 + 5
    expected[bit // 8] = 1 << (bit % 8)
    # Entry 21 of position 3 takes bits 252 to 263 of the field at byte 416
    expected[128 + 96 * 3 + 31] = 0xF0
    expected[128 + 96 * 3 + 32] = 0xFF
    # Entry 1 of position 0 takes bits 12 to 23
    expected[128 + 1] = 0xF0
    expected[128 + 2] = 0x7F
    assert data == bytes(expected)
    assert scalar_sparse.entry(data, 3, 2, 5) == (-1, 1)
    assert scalar_sparse.entry(data, 0, 0, 1) == (2047, 0)
    back_values, back_selects = sparse.unpack_set(data)
    assert np.array_equal(back_values, values) and np.array_equal(back_selects, selects)
    with pytest.raises(ValueError):
        sparse.pack_set(values + 2048, selects)


def transformed_twin(rng, desc, limit=127):
    """Dense kernels with every odd input block zero, and their sets from plain matrix products."""
    w = rng.integers(-limit, limit + 1, size=(desc.ob, desc.ib, 8, 8, 3, 3))
    w[:, 1::2] = 0
    values = np.zeros((desc.ob, desc.input_pairs, 16, 8, 8), dtype=np.int64)
    for ob in range(desc.ob):
        for pair in range(desc.input_pairs):
            for o in range(8):
                for k in range(8):
                    u = G2 @ w[ob, 2 * pair, o, k] @ G2.T
                    values[ob, pair, :, o, k] = u.reshape(16)
    dense_raw = w.astype(np.int8).reshape(-1).tobytes()
    return dense_raw, sparse.pack_sets(values, np.zeros_like(values))


def dense_t(desc, x, dense_raw, table):
    acc, wsum = layer.int8_acc(desc, x, dense_raw)
    bias = np.array([row[0] for row in table[: desc.out_c]])
    return acc - desc.zp_in * wsum[:, None, None] + bias[:, None, None]


EXACT_LAYERS = [
    (dict(in_w=9, in_h=7, in_c=20, out_c=12, zp_in=-77), [0, 1, 17, 63]),
    (dict(in_w=5, in_h=6, in_c=40, out_c=9, zp_in=50, pad=0), None),
    (dict(in_w=12, in_h=8, in_c=3, out_c=16, zp_in=-128, pool=spec.POOL_MAX), [1, 61]),
    (dict(in_w=1, in_h=5, in_c=72, out_c=8, zp_in=7, act=spec.ACT_LEAKY, leaky_mult=-20000, leaky_shift=16), None),
]


@pytest.mark.parametrize("number", range(len(EXACT_LAYERS)))
def test_sets_of_dense_kernels_give_dense_bytes(number):
    rng = np.random.default_rng(200 + number)
    fields, shifts = EXACT_LAYERS[number]
    desc = sparse_layer(**fields)
    dense_raw, raw = transformed_twin(rng, desc)
    x = rng.integers(-128, 128, size=(desc.ib * 8, desc.in_h, desc.in_w))
    params, table = informative_params(rng, desc, x, raw, shifts)

    f2 = copy.copy(desc)
    f2.sparse = 0
    direct = copy.copy(f2)
    direct.mode = spec.MODE_DIRECT
    t = dense_t(f2, x, dense_raw, table)
    assert t.min() >= -(1 << 29) and t.max() < 1 << 29
    outputs = [layer.run_layer(d, x, r, params) for d, r in ((desc, raw), (f2, dense_raw), (direct, dense_raw))]
    print(f"exact check {number}: {desc.in_w}x{desc.in_h}x{desc.in_c} -> {desc.out_c}, {outputs[0].size} outputs")
    assert np.array_equal(outputs[0], outputs[1]) and np.array_equal(outputs[0], outputs[2])
    assert len(np.unique(outputs[0])) > 10


def test_exact_check_stops_at_the_quarter_range():
    """Dense sums past 2^29 saturate in SPARSE at a quarter of the dense range, and nowhere else do they differ."""
    rng = np.random.default_rng(300)
    desc = sparse_layer(in_w=6, in_h=4, in_c=16, out_c=8, zp_in=-9)
    dense_raw, raw = transformed_twin(rng, desc)
    x = rng.integers(-128, 128, size=(desc.ib * 8, desc.in_h, desc.in_w))

    # Biases around the edge of the quarter range, one channel per side, with a shift that keeps the top bits
    edges = [(1 << 29) - 200000, 1 << 29, (1 << 30), -(1 << 29) - 150000, -(1 << 29) + 200000, 0, (1 << 31) - 1, -(1 << 31)]
    table = [(bias, 1 << 20, 44) for bias in edges]
    params = records(table)
    f2 = copy.copy(desc)
    f2.sparse = 0
    dense = layer.run_layer(f2, x, dense_raw, params)[: desc.out_c]
    got = layer.run_layer(desc, x, raw, params)[: desc.out_c]
    t = dense_t(f2, x, dense_raw, table)
    outside = (t < -(1 << 29)) | (t >= 1 << 29)
    differs = dense != got
    print(f"quarter range: {int(outside.sum())} sums outside, {int(differs.sum())} outputs differ")
    assert outside.any() and (~outside).any()
    assert differs.any() and not (differs & ~outside).any()
    assert np.array_equal(got, plain_loops(desc, x, raw, table))


def test_products_sums_and_weight_sum_reach_their_bounds():
    """8,192 input channels of -128 against values of -2,048 at position (1, 1)."""
    desc = sparse_layer(in_w=4, in_h=4, in_c=8192, out_c=8, pad=0)
    rng = np.random.default_rng(400)
    values, selects = random_sets(rng, desc)
    values[:, :, sparse.WSUM_POSITION] = -2048
    raw = sparse.pack_sets(values, selects)
    x = np.full((desc.ib * 8, 4, 4), -128)
    peaks = sparse.transform_bounds(desc, x, raw)
    print(f"peaks {peaks}")
    assert peaks["u"] == 2048 and peaks["v"] == 512
    assert peaks["product"] == 1 << 20
    assert peaks["m"] == 1 << 32
    assert peaks["wsum"] == 1 << 23

    # The sum saturates step 3 through the bias term alone
    params = records([(0, 1 << 30, 30)] * 8)
    assert np.all(layer.run_layer(desc, x, raw, params)[:8] == 127)


def extreme_tiles(rows, cols):
    """V of every tile whose cells in rows x cols take -128 or 127, the others 0."""
    cells = [(r, c) for r in rows for c in cols]
    tiles = np.zeros((1 << len(cells), 4, 4), dtype=np.int64)
    for number, bits in enumerate(itertools.product((-128, 127), repeat=len(cells))):
        for (r, c), value in zip(cells, bits):
            tiles[number, r, c] = value
    v = np.einsum("ak,nkl,bl->nab", BT, tiles, BT).reshape(len(tiles), 16)
    return v, tiles


def worst_tile(in_c=8192):
    """The 4x4 layer whose output entry reaches the largest |A^T M A| over every extreme input pair.

    Each entry picks per position the better of its two lanes and the sign of its value, and the best
    pair of tiles is taken at every entry of the input channels. Cells outside the entry's receptive
    field hold -128, so every input is -128 or 127, and ZP_IN is -128. Returns the largest
    contribution of one entry, the output pixel that reaches it and the layer's operands.
    """
    best = 0
    for a, b in itertools.product(range(2), repeat=2):
        coefficients = np.outer(AT[a], AT[b]).reshape(16)
        rows = sorted({k for i in range(4) if AT[a][i] for k in range(4) if BT[i][k]})
        cols = sorted({k for j in range(4) if AT[b][j] for k in range(4) if BT[j][k]})
        v, tiles = extreme_tiles(rows, cols)
        signed_v = coefficients[None] * v
        gain = np.where(signed_v < 0, -2048 * signed_v, 2047 * signed_v)
        totals = np.maximum(gain[:, None, :], gain[None, :, :]).sum(axis=2)
        first, second = np.unravel_index(int(np.argmax(totals)), totals.shape)
        if totals[first, second] > best:
            best = int(totals[first, second])
            cells = np.zeros((4, 4), dtype=bool)
            cells[np.ix_(rows, cols)] = True
            worst = (a, b, cells, tiles[first], tiles[second], gain[first] >= gain[second], signed_v[first], signed_v[second])

    # Build the layer: lane k of block 2j holds the first tile, lane k of block 2j + 1 the second
    a, b, cells, first, second, take_first, v_first, v_second = worst
    desc = sparse_layer(in_w=4, in_h=4, in_c=in_c, out_c=8, pad=0, zp_in=-128)
    x = np.zeros((desc.ib * 8, 4, 4), dtype=np.int64)
    halves = x.reshape(desc.input_pairs, 2, 8, 4, 4)
    halves[:, 0] = np.where(cells, first, -128)
    halves[:, 1] = np.where(cells, second, -128)
    chosen = np.where(take_first, v_first, v_second)
    entry_values = np.where(chosen < 0, -2048, 2047)
    values = np.broadcast_to(entry_values[None, None, :, None, None], (1, desc.input_pairs, 16, 8, 8)).copy()
    selects = np.broadcast_to((~take_first).astype(np.int64)[None, None, :, None, None], values.shape).copy()
    return best, (a, b), desc, x, sparse.pack_sets(values, selects)


def test_output_transform_stays_inside_36_bits():
    """The largest |A^T M A| that legal operands give stays below 2^35, and the model reaches it."""
    best, (a, b), desc, x, raw = worst_tile()
    print(f"largest contribution of one entry {best}, of 4,096 entries {4096 * best} against 2^35 = {1 << 35}")
    assert 4096 * best < 1 << 35
    assert np.all(np.abs(x) <= 128) and set(np.unique(x)) == {-128, 127}

    peaks = sparse.transform_bounds(desc, x, raw)
    acc, _ = sparse.layer_acc(desc, x, raw)
    assert peaks["u"] == 2048 and peaks["v"] <= 512
    assert peaks["y"] == 4096 * best == int(acc[0, a, b])


def test_plain_loops_take_the_extreme_legal_tile():
    """The plain loops give the model's A^T M A and bytes on that tile, without an overflow."""
    best, (a, b), desc, x, raw = worst_tile()
    print(f"plain loops on {desc.in_c} input channels, expecting A^T M A = {4096 * best} at pixel ({a}, {b})")
    sets = scalar_sparse.sets_of(raw, desc.input_pairs)

    def pixel(c, y, column):
        return int(x[c, y, column])

    acc, _, _ = scalar_sparse.layer_acc(desc, pixel, sets)
    model_acc, wsum = sparse.layer_acc(desc, x, raw)
    assert np.array_equal(np.array(acc), model_acc)
    assert acc[0][a][b] == 4096 * best

    # Step 3 saturates every output of this tile, so the bytes keep only the sign of each sum
    table = [(0, 1 << 30, 40)] * 8
    expected = scalar_sparse.layer(desc, pixel, sets, table.__getitem__)
    model = layer.run_layer(desc, x, raw, records(table))[:8]
    assert np.array_equal(model, np.array(expected))
    assert np.array_equal(model < 0, model_acc - 4 * desc.zp_in * wsum[:, None, None] < 0)


def test_a_tile_past_36_bits_raises():
    """Twice the legal input channels of the extreme tile take A^T M A past 2^35, and both references stop."""
    best, (a, b), desc, x, raw = worst_tile(in_c=2 * spec.MAX_CHANNELS)
    print(f"{desc.in_c} input channels, A^T M A reaches {2 * 4096 * best} at pixel ({a}, {b})")
    assert 2 * 4096 * best > (1 << 35) - 1
    message = rf"tile \(0, 0\), pixel \({a}, {b}\): A\^T M A = {2 * 4096 * best} leaves the signed 36-bit range"
    with pytest.raises(OverflowError, match=message):
        sparse.layer_acc(desc, x, raw)
    sets = scalar_sparse.sets_of(raw, desc.input_pairs)
    with pytest.raises(OverflowError, match=message):
        scalar_sparse.layer_acc(desc, lambda c, y, xx: int(x[c, y, xx]), sets)


def test_an_accumulator_entry_past_36_bits_raises():
    """M past 2^35 stops the model and the plain loops at the entry, and A^T M A past it at the pixel."""
    m = np.zeros((8, 2, 3, 16), dtype=np.int64)
    m[5, 1, 2, 9] = 1 << 35
    with pytest.raises(OverflowError, match=r"output channel 5, tile \(1, 2\), position 9: M = 34359738368"):
        sparse.accumulate(m)
    m[5, 1, 2, 9] = 0
    m[5, 1, 2, 5] = -(1 << 35)
    assert np.all(sparse.accumulate(m)[5, 2:4, 4:6] == -(1 << 35))
    m = np.full((1, 1, 1, 16), 1 << 32, dtype=np.int64)
    with pytest.raises(OverflowError, match=r"tile \(0, 0\), pixel \(0, 0\): A\^T M A = 38654705664"):
        sparse.accumulate(m)

    # Hand-made entry of 2^27, beyond the 12 bits of a set, against extreme inputs at lane 3
    desc = sparse_layer(in_w=4, in_h=4, in_c=8, out_c=8, pad=0)
    x = np.zeros((8, 4, 4), dtype=np.int64)
    x[3] = [[127, -128, 127, -128], [-128, 127, -128, 127], [127, -128, 127, -128], [-128, 127, -128, 127]]
    v = (BT @ x[3] @ BT.T).reshape(16)
    position = int(np.argmax(np.abs(v)))
    value = int(v[position]) << 27
    print(f"V = {int(v[position])} at position {position}, M = {value}")
    assert abs(value) > 1 << 35

    def sets(ob, j):
        return lambda p, o, k: ((1 << 27) if (p, o, k) == (position, 6, 3) else 0, 0)

    message = rf"output channel 6, tile \(0, 0\), position {position}: M = {value} leaves"
    with pytest.raises(OverflowError, match=message):
        scalar_sparse.layer_acc(desc, lambda c, y, xx: int(x[c, y, xx]), sets)


def placed(desc):
    """Scratchpad regions one after another with the least legal pitches."""
    cursor = 0
    shapes = desc.regions()
    for name in ("IN", "RES", "OUT"):
        _, _, _, planes, rows, words = shapes[name + "0"] if name + "0" in shapes else (0, 0, 0, 1, 1, 1)
        size = (planes - 1) * rows * words + (rows - 1) * words + words
        setattr(desc, name.lower() + "_rp", words)
        setattr(desc, name.lower() + "_pp", rows * words)
        setattr(desc, name.lower() + "_base0", cursor)
        setattr(desc, name.lower() + "_base1", cursor + size)
        cursor += 2 * size
    return desc


def check_of(**fields):
    base = dict(mode=spec.MODE_F2, sparse=1, in_w=4, in_h=4, in_c=16, out_c=8, pad=1, band_rows=1, blocks=1)
    base.update(fields)
    return placed(Descriptor(**base)).check()


@pytest.mark.parametrize(
    "fields,check",
    [
        (dict(), 0),
        (dict(fmt=spec.FMT_FP16), 2),
        (dict(mode=spec.MODE_DIRECT), 2),
        (dict(mode=spec.MODE_F4, fmt=spec.FMT_FP16), 2),
        (dict(mode=spec.MODE_DEPTHWISE, out_c=16), 2),
        (dict(mode=spec.MODE_1X1, pad=0), 2),
        (dict(mode=spec.MODE_MATMUL, pad=0, in_h=1), 2),
        (dict(mode=spec.MODE_DIRECT, stride2=1), 2),
        (dict(stride2=1), 3),
        (dict(stride2=1, fmt=spec.FMT_FP16), 2),
        (dict(in_c=40, stream=1, blocks=1), 9),
        (dict(in_c=40, stream=1, blocks=3), 9),
        (dict(in_c=40, stream=1, blocks=2), 0),
        (dict(in_c=40, stream=1, blocks=4), 0),
        (dict(in_c=40, stream=1, blocks=5), 0),
        (dict(in_c=40, stream=1, blocks=7), 0),
        (dict(in_c=40, blocks=3), 0),
        (dict(in_c=40, sparse=0, stream=1, blocks=3), 0),
        (dict(in_c=8 * 156, blocks=1), 0),
        (dict(in_c=8 * 155, blocks=1), 0),
        (dict(in_c=8 * 157, blocks=1), 12),
        (dict(in_c=8 * 78, out_c=16, blocks=2), 0),
        (dict(in_c=8 * 80, out_c=16, blocks=2), 12),
        (dict(in_c=8 * 160, stream=1, blocks=156), 0),
        (dict(in_c=8 * 160, stream=1, blocks=158), 12),
        (dict(in_c=8 * 157, stream=1, blocks=157), 12),
        (dict(in_c=8 * 155, stream=1, blocks=157), 0),
    ],
)
def test_descriptor_checks(fields, check):
    assert check_of(**fields) == check


def test_sparse_bit_and_derived_sizes():
    desc = sparse_layer(in_w=56, in_h=56, in_c=64, out_c=64)
    word = int.from_bytes(desc.pack()[:4], "little")
    assert word & 0x00040000 and Descriptor.unpack(desc.pack()).sparse == 1
    assert desc.input_pairs == 4 and desc.weight_bytes == 8 * 4 * 1664
    assert desc.tile_steps() == 25088
    dense = copy.copy(desc)
    dense.sparse = 0
    assert dense.tile_steps() == 50176
    assert desc.regions() == dense.regions()
    assert sparse_layer(in_w=4, in_h=4, in_c=40, out_c=8).input_pairs == 3


@pytest.mark.parametrize(
    "ib,blocks,pairs,blocks_per_chunk",
    [(20, 8, [4, 3, 3], [8, 6, 6]), (5, 4, [2, 1], [4, 1]), (5, 2, [1, 1, 1], [2, 2, 1]), (7, 7, [4], [7]),
     (7, 9, [4], [7]), (6, 4, [2, 1], [4, 2]), (1, 1, [1], [1])],
)
def test_streaming_chunks_hold_whole_pairs(ib, blocks, pairs, blocks_per_chunk):
    desc = sparse_layer(in_w=4, in_h=4, in_c=8 * ib, out_c=8, stream=1, blocks=blocks)
    assert desc.chunk_units() == pairs and desc.chunk_blocks() == blocks_per_chunk
    assert sum(desc.chunk_blocks()) == ib
    dense = copy.copy(desc)
    dense.sparse = 0
    assert dense.chunk_units() == dense.chunk_blocks()


def generated_sets(layer_item):
    data = {"description": "sets", "seed": 3, "layers": [layer_item]}
    generator = gen_case.Generator("sets", data)
    generator.build()
    _, desc, arrays = generator.case.layers[0]
    return desc, arrays, generator


@pytest.mark.parametrize("kind", ["random", "clear", "set"])
@pytest.mark.parametrize("odd", ["clear", "set"])
def test_generator_selects(kind, odd):
    item = {"mode": "f2", "sparse": True, "in": [5, 4, 40], "out_c": 8, "pad": 1, "sparse_selects": kind,
            "sparse_odd_selects": odd, "sparse_values": [-5, 9]}
    desc, arrays, _ = generated_sets(item)
    values, selects = sparse.split_sets(desc, arrays["operands"][0])
    assert values.min() >= -5 and values.max() <= 9 and desc.sparse
    assert np.all(selects[:, -1] == int(odd == "set"))
    others = selects[:, :-1]
    if kind == "random":
        assert 0 < others.mean() < 1
    else:
        assert np.all(others == int(kind == "set"))


def test_generator_zero_odd_blocks_and_twin():
    item = {"mode": "direct", "in": [6, 5, 24], "out_c": 8, "pad": 1, "zero_odd_blocks": True}
    desc, arrays, base = generated_sets(item)
    blocks = np.frombuffer(arrays["operands"][0], dtype=np.int8).reshape(desc.ob, desc.ib, 576)
    assert not blocks[:, 1::2].any() and blocks[:, 0::2].any()

    data = {"description": "twin", "seed": 3, "sparse_twin": True, "layers": [item]}
    (_, _), (name, twin) = list(gen_case.cases_of_data("twin", data))
    generator = gen_case.Generator(name, twin)
    generator.build()
    assert generator.case.layers[0][1].sparse == 1
    assert generator.driver.block.expected_writes() == base.driver.block.expected_writes()


def test_generator_refuses_a_twin_past_the_quarter_range():
    item = {"mode": "direct", "in": [6, 5, 16], "out_c": 8, "pad": 1, "zero_odd_blocks": True,
            "params": [[1 << 30, 1 << 20, 44]]}
    data = {"description": "twin", "seed": 3, "sparse_twin": True, "layers": [item]}
    (_, _), (name, twin) = list(gen_case.cases_of_data("twin", data))
    with pytest.raises(gen_case.CaseError):
        gen_case.Generator(name, twin).build()
