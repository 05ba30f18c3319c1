"""FP16 numerics: fused sum, exact transforms and whole layers against plain loops in exact rationals."""
from fractions import Fraction

import numpy as np
import pytest

import fp
import fp_layer
import scalar_fp
import spec
from descriptor import Descriptor


def f16(values):
    return np.asarray(values, dtype=np.float16).view(np.uint16)


def random16(rng, shape, scale=1.0, specials=0.0, subnormals=0.0):
    bits = f16(rng.uniform(-scale, scale, size=shape))
    if subnormals:
        pick = rng.random(shape) < subnormals
        bits = np.where(pick, rng.integers(1, 0x400, size=shape) | (rng.integers(0, 2, size=shape) << 15), bits)
    if specials:
        pick = rng.random(shape) < specials
        table = np.array([0x7C00, 0xFC00, 0x7E00, 0x7C01, 0x8000, 0x0000], dtype=np.uint16)
        bits = np.where(pick, table[rng.integers(0, len(table), size=shape)], bits)
    return bits.astype(np.uint16)


def weight_bytes(desc, w16):
    """Memory image of FP16 weights in pair blocks."""
    if desc.mode == spec.MODE_DEPTHWISE:
        data = np.zeros((desc.ob, desc.pair_bytes // 2), dtype=np.uint16)
        full = np.zeros((desc.ob * 8, 9), dtype=np.uint16)
        full[: desc.out_c] = w16.reshape(desc.out_c, 9)
        data[:, :72] = full.reshape(desc.ob, 72)
        return data.astype("<u2").tobytes()
    taps = desc.kernel**2
    full = np.zeros((desc.ob * 8, desc.ib * 8, taps), dtype=np.uint16)
    full[: desc.out_c, : desc.in_c] = w16.reshape(desc.out_c, desc.in_c, taps)
    return full.reshape(desc.ob, 8, desc.ib, 8, taps).transpose(0, 2, 1, 3, 4).astype("<u2").tobytes()


def param_bytes(bias, scale):
    data = bytearray()
    for b, s in zip(np.asarray(bias, dtype=np.float32), np.asarray(scale, dtype=np.float32)):
        data += b.tobytes() + s.tobytes() + bytes(8)
    return bytes(data)


# Fused sum
def test_design_review_fused_sum():
    x = f16([1, 2**-11, 2**-12, 0, 2**-12, 0, 2**-12, 0])
    w = f16([1, 1, 2**-12, 0, 2**-12, 0, 2**-12, 0])
    total = fp_layer.dot(fp.f16_to_f32(x), fp.f16_to_f32(w))
    assert fp.f32_to_f16(total) == 0x3C01

    # Pairwise rounding of lanes (0, 1), (2, 3), ... into FP32 loses the tie-breaking bit
    pairs = np.float32(0)
    products = [Fraction(float(a)) * Fraction(float(b)) for a, b in zip(x.view(np.float16), w.view(np.float16))]
    for lane in range(0, 8, 2):
        pairs = np.float32(pairs + fp.rne32_fraction(products[lane] + products[lane + 1]))
    assert fp.f32_to_f16(pairs) == 0x3C00


def test_design_review_layers():
    desc = Descriptor(mode=spec.MODE_1X1, fmt=1, in_w=1, in_h=1, in_c=8, out_c=1)
    x = f16([1, 2**-11, 2**-12, 0, 2**-12, 0, 2**-12, 0]).reshape(8, 1, 1)
    w = f16([1, 1, 2**-12, 0, 2**-12, 0, 2**-12, 0]).reshape(1, 8, 1, 1)
    out = fp_layer.run_fp16(desc, x, weight_bytes(desc, w), param_bytes([0.0] * 8, [1.0] * 8))
    assert out[0, 0, 0] == 0x3C01
    zero = np.zeros_like(w)
    out = fp_layer.run_fp16(desc, x, weight_bytes(desc, zero), param_bytes([-0.0] * 8, [1.0] * 8))
    assert out[0, 0, 0] == 0x0000


def random_terms(rng, count, width):
    sign = rng.integers(0, 2, size=count)
    m = rng.integers(0, 1 << width, size=count) >> rng.integers(0, width, size=count)
    q = rng.integers(-160, 60, size=count) if rng.random() < 0.5 else rng.integers(-8, 8, size=count)
    return sign, m, q


@pytest.mark.parametrize("width", [48, 24])
def test_fused_sum_against_definition(width):
    rng = np.random.default_rng(width)
    for _ in range(400):
        count = int(rng.integers(1, 26))
        sign, m, q = random_terms(rng, count, width)
        if rng.random() < 0.3:
            # Near cancellation
            m[-1] = m[0]
            q[-1] = q[0]
            sign[-1] = 1 - sign[0]
        terms = fp.Terms(sign[None], m[None], q[None], np.zeros((1, count), bool), np.zeros((1, count), bool))
        got = fp.fsum(terms, width, 3)[0]
        listed = [(int(s), int(a), int(b)) if a else (int(s), 0) for s, a, b in zip(sign, m, q)]
        want = scalar_fp.to_f32(scalar_fp.fused_sum(listed, width, 3))
        assert got.view(np.uint32) == want.view(np.uint32), (sign, m, q)


def test_fused_sum_specials_and_zeros():
    nan, inf = np.float32(np.nan), np.float32(np.inf)
    cases = [
        ([-0.0, -0.0], [1.0, 1.0], -0.0),
        ([-0.0, 0.0], [1.0, 1.0], 0.0),
        ([-0.0, 0.0], [1.0, -1.0], -0.0),
        ([1.0, -1.0], [1.0, 1.0], 0.0),
        ([inf, 1.0], [1.0, 1.0], inf),
        ([inf, 1.0], [-1.0, 1.0], -inf),
        ([inf, inf], [1.0, -1.0], nan),
        ([inf, 1.0], [0.0, 1.0], nan),
        ([nan, 1.0], [0.0, 1.0], nan),
    ]
    for v, u, want in cases:
        got = fp_layer.dot(np.array(v, np.float32), np.array(u, np.float32))
        if np.isnan(want):
            assert np.isnan(got)
        else:
            assert got.view(np.uint32) == np.float32(want).view(np.uint32)


def test_subnormal_rounding():
    smallest = np.float32(2.0**-149)
    got = fp_layer.dot(np.array([smallest, smallest], np.float32), np.array([0.5, 0.25], np.float32))
    assert got == smallest
    got = fp_layer.dot(np.array([smallest], np.float32), np.array([0.5], np.float32))
    assert got.view(np.uint32) == 0
    got = fp_layer.dot(np.array([np.float32(3.0e38)], np.float32), np.array([np.float32(2.0)], np.float32))
    assert np.isinf(got)


# Transforms
@pytest.mark.parametrize("mode", [spec.MODE_F2, spec.MODE_F4])
def test_input_transform_is_exact(mode):
    rng = np.random.default_rng(mode)
    _, n, bt, _ = fp_layer.tile_shape(mode)
    tiles = random16(rng, (60, n, n), scale=60000.0, specials=0.05, subnormals=0.1)
    got = fp_layer.input_transform(mode, tiles)
    rows = scalar_fp.BT_F2 if mode == spec.MODE_F2 else scalar_fp.BT_F4
    for index in range(tiles.shape[0]):
        d = [[scalar_fp.from_f16(tiles[index, r, c]) for c in range(n)] for r in range(n)]
        want = scalar_fp.transform(rows, d, rows)
        for i in range(n):
            for j in range(n):
                expected = scalar_fp.to_f32(want[i][j])
                if np.isnan(expected):
                    assert np.isnan(got[index, i, j])
                else:
                    assert got[index, i, j].view(np.uint32) == expected.view(np.uint32)


@pytest.mark.parametrize("mode", [spec.MODE_F2, spec.MODE_F4])
def test_kernel_transform_is_exact(mode):
    rng = np.random.default_rng(10 + mode)
    kernels = random16(rng, (40, 3, 3), scale=2.0, specials=0.05, subnormals=0.1)
    got = fp_layer.kernel_transform(mode, kernels)
    g = scalar_fp.G_F2 if mode == spec.MODE_F2 else scalar_fp.g_f4()
    for index in range(kernels.shape[0]):
        d = [[scalar_fp.from_f16(kernels[index, r, c]) for c in range(3)] for r in range(3)]
        want = scalar_fp.transform(g, d, g)
        for i in range(len(g)):
            for j in range(len(g)):
                expected = scalar_fp.to_f32(want[i][j])
                if np.isnan(expected):
                    assert np.isnan(got[index, i, j])
                else:
                    assert got[index, i, j].view(np.uint32) == expected.view(np.uint32)


def test_f4_constants():
    assert fp.as_f32(np.uint32(fp_layer.C6_BITS)) == np.float32(1.0 / 6.0)
    assert fp.as_f32(np.uint32(fp_layer.C12_BITS)) == np.float32(1.0 / 12.0)
    assert fp.as_f32(np.uint32(fp_layer.C24_BITS)) == np.float32(1.0 / 24.0)
    c6 = Fraction(float(fp.as_f32(np.uint32(fp_layer.C6_BITS))))
    assert c6 == Fraction(fp_layer.C24_UNITS * 4, 1 << fp_layer.G_F4_SHIFT)


def test_nan_reaches_only_read_positions():
    # A NaN at a tile corner is read only by the rows and columns of B^T whose corner coefficient is nonzero
    for mode in (spec.MODE_F2, spec.MODE_F4):
        _, n, bt, _ = fp_layer.tile_shape(mode)
        tile = np.zeros((n, n), dtype=np.uint16)
        tile[0, 0] = 0x7E00
        v = fp_layer.input_transform(mode, tile)
        reach = np.outer(bt[:, 0] != 0, bt[:, 0] != 0)
        assert np.array_equal(np.isnan(v), reach)


# Whole layers
LAYERS = [
    (spec.MODE_DIRECT, dict(in_w=6, in_h=5, in_c=5, out_c=3, pad=1, act=1)),
    (spec.MODE_DIRECT, dict(in_w=7, in_h=6, in_c=9, out_c=2, stride2=1, pad=1, act=3, fp_leaky=0x3DCCCCCD)),
    (spec.MODE_F2, dict(in_w=6, in_h=5, in_c=5, out_c=3, pad=1, act=2)),
    (spec.MODE_F2, dict(in_w=5, in_h=6, in_c=3, out_c=2, pool=1)),
    (spec.MODE_F4, dict(in_w=6, in_h=5, in_c=5, out_c=3, pad=1)),
    (spec.MODE_F4, dict(in_w=9, in_h=7, in_c=2, out_c=2, pad=1, pool=2, res=1, fp_res_scale=0x3F000000)),
    (spec.MODE_DEPTHWISE, dict(in_w=6, in_h=5, in_c=5, out_c=5, pad=1, stride2=1)),
    (spec.MODE_DEPTHWISE, dict(in_w=5, in_h=4, in_c=9, out_c=9, pad=1, act=1)),
    (spec.MODE_1X1, dict(in_w=4, in_h=3, in_c=11, out_c=3, res=1, fp_res_scale=0x3FC00000)),
    (spec.MODE_1X1, dict(in_w=5, in_h=5, in_c=3, out_c=2, stride2=1, act=2)),
    (spec.MODE_MATMUL, dict(in_w=6, in_h=1, in_c=17, out_c=3)),
    (spec.MODE_F2, dict(in_w=9, in_h=8, in_c=9, out_c=2, stride2=1, pad=1, act=3, fp_leaky=0x3DCCCCCD)),
    (spec.MODE_F2, dict(in_w=8, in_h=9, in_c=3, out_c=3, stride2=1, res=1, fp_res_scale=0x3F000000)),
    (spec.MODE_F2, dict(in_w=4, in_h=4, in_c=2, out_c=1, stride2=1)),
]


@pytest.mark.parametrize("special", [False, True], ids=["finite", "specials"])
@pytest.mark.parametrize("mode,fields", LAYERS, ids=[f"{mode}-{n}" for n, (mode, _) in enumerate(LAYERS)])
def test_layer_against_plain_loops(mode, fields, special):
    desc = Descriptor(mode=mode, fmt=1, **fields)
    rng = np.random.default_rng(mode * 31 + desc.in_w + 7 * special)
    x16 = random16(rng, (desc.ib * 8, desc.in_h, desc.in_w), scale=4.0, specials=0.03 * special, subnormals=0.05)
    x16[desc.in_c :] = 0x7E00
    k = desc.kernel
    shape = (desc.out_c, 3, 3) if mode == spec.MODE_DEPTHWISE else (desc.out_c, desc.in_c, k, k)
    w16 = random16(rng, shape, scale=1.0, specials=0.03 * special, subnormals=0.05)
    bias = rng.uniform(-1, 1, desc.ob * 8).astype(np.float32)
    bias[::3] = np.float32(-0.0)
    scale = rng.uniform(0.25, 2, desc.ob * 8).astype(np.float32)
    res16 = None
    if desc.res:
        res16 = random16(rng, (desc.ob * 8, desc.out_h, desc.out_w), scale=2.0, specials=0.03 * special)
    got = fp_layer.run_fp16(desc, x16, weight_bytes(desc, w16), param_bytes(bias, scale), res16)
    want = scalar_fp.layer(desc, x16, w16, bias, scale, res16)
    assert np.array_equal(got[: desc.out_c], want), np.argwhere(got[: desc.out_c] != want)[:4]
    assert not got[desc.out_c :].any()


def test_depthwise_special_stays_in_its_channel():
    desc = Descriptor(mode=spec.MODE_DEPTHWISE, fmt=1, in_w=6, in_h=5, in_c=8, out_c=8, pad=1)
    rng = np.random.default_rng(5)
    x16 = random16(rng, (8, 5, 6))
    x16[3, 2, 2] = 0x7C00
    w16 = random16(rng, (8, 3, 3))
    w16[6, 1, 1] = 0x7E00
    out = fp_layer.run_fp16(desc, x16, weight_bytes(desc, w16), param_bytes([0.0] * 8, [1.0] * 8))
    special = (out & 0x7C00) == 0x7C00
    assert special[3].any() and special[6].all()
    assert not special[[0, 1, 2, 4, 5, 7]].any()


def test_winograd_nan_at_corner_reaches_only_its_outputs():
    # A NaN at input (0, 0) of an F(2x2) tile without padding is read by output (0, 0) only
    desc = Descriptor(mode=spec.MODE_F2, fmt=1, in_w=4, in_h=4, in_c=1, out_c=1)
    x16 = np.zeros((8, 4, 4), dtype=np.uint16)
    x16[0] = random16(np.random.default_rng(6), (4, 4))
    x16[0, 0, 0] = 0x7E00
    w16 = random16(np.random.default_rng(7), (1, 1, 3, 3))
    out = fp_layer.run_fp16(desc, x16, weight_bytes(desc, w16), param_bytes([0.0] * 8, [1.0] * 8))
    assert out[0, 0, 0] == 0x7E00
    assert not (((out[0] & 0x7C00) == 0x7C00).sum() > 1)
