"""Stride-2 Winograd: F(3x3,2x2) matrices, INT8 against direct stride 2, bounds and FP16 special values."""
import dataclasses
from fractions import Fraction

import numpy as np
import pytest

import fp_layer
import layer
import polyphase
import spec
import test_fp
import winograd
from descriptor import Descriptor

HALF = Fraction(1, 2)


def exact(matrix):
    return [[Fraction(value) for value in row] for row in matrix]


def product(left, right):
    return [[sum(left[i][k] * right[k][j] for k in range(len(right))) for j in range(len(right[0]))] for i in range(len(left))]


def transposed(matrix):
    return [list(row) for row in zip(*matrix)]


def direct_s2(d, g, out):
    """Stride-2 correlation of a window d with a 3x3 kernel g: out x out outputs."""
    return [[sum(d[2 * y + ky][2 * x + kx] * g[ky][kx] for ky in range(3) for kx in range(3)) for x in range(out)]
            for y in range(out)]


def s2_tile_exact(d, g):
    """3x3 stride-2 output of a 7x7 window through the four phases, in exact rationals with G'."""
    bt, at, gm = exact(winograd.BT_S2), exact(winograd.AT_S2), [list(row) for row in winograd.G_S2_FRACTIONS]
    m = [[Fraction(0)] * 4 for _ in range(4)]
    for phase, (p, q) in enumerate(polyphase.PHASES):
        tile = [[Fraction(0)] * 4 for _ in range(4)]
        for a in range(4 - p):
            for b in range(4 - q):
                tile[a][b] = Fraction(d[p + 2 * a][q + 2 * b])
        sub = [[Fraction(g[2 * a + p][2 * b + q]) if 2 * a + p <= 2 and 2 * b + q <= 2 else Fraction(0)
                for b in range(2)] for a in range(2)]
        u = product(product(gm, sub), transposed(gm))
        v = product(product(bt, tile), transposed(bt))
        for i in range(4):
            for j in range(4):
                m[i][j] += u[i][j] * v[i][j]
    return product(product(at, m), transposed(at))


# Matrices
def test_matrices_follow_the_points():
    # A'^T rows are the powers 0 to 2 of the points 0, 1, -1, with infinity in the last column
    rows = winograd.interpolation_rows(winograd.S2_POINTS)
    assert np.array_equal(winograd.AT_S2, np.array(rows).T)
    assert np.array_equal(2 * np.array(winograd.G_S2_FRACTIONS, dtype=object), winograd.G2_S2)
    assert np.array_equal(fp_layer.BT_S2, winograd.BT_S2)
    assert np.array_equal(fp_layer.G2_S2, winograd.G2_S2)
    assert np.array_equal(fp_layer.AT_S2, winograd.AT_S2)


def test_one_dimensional_identity_is_exact():
    # F(3,2): y = A'^T [(G' g) * (B'^T d)] for every unit input and kernel
    bt, at, gm = exact(winograd.BT_S2), exact(winograd.AT_S2), [list(row) for row in winograd.G_S2_FRACTIONS]
    for k in range(4):
        for t in range(2):
            d = [[Fraction(int(i == k))] for i in range(4)]
            g = [[Fraction(int(i == t))] for i in range(2)]
            u = product(gm, g)
            v = product(bt, d)
            y = product(at, [[u[i][0] * v[i][0]] for i in range(4)])
            assert [row[0] for row in y] == [d[i + t][0] for i in range(3)]


def test_phases_reproduce_direct_stride2_exactly():
    rng = np.random.default_rng(21)
    for _ in range(300):
        d = rng.integers(-1000, 1000, size=(7, 7)).tolist()
        g = rng.integers(-1000, 1000, size=(3, 3)).tolist()
        assert s2_tile_exact(d, g) == direct_s2(d, g, 3)


def test_int8_tile_equals_direct_stride2():
    rng = np.random.default_rng(22)
    for count in range(3000):
        values = [-128, 127, 0, -1] if count % 2 else list(range(-128, 128))
        d = rng.choice(values, size=(7, 7)).astype(np.int64)
        g = rng.choice(values, size=(3, 3)).astype(np.int64)
        assert np.array_equal(winograd.s2_tile_int8(d, g), np.array(direct_s2(d, g, 3)))


def test_forced_zeros_meet_only_zero_weights():
    # Row a = 3 of phases with p = 1 and column b = 3 with q = 1 never reach an output: any value there
    # changes nothing
    rng = np.random.default_rng(23)
    for phase, (p, q) in enumerate(polyphase.PHASES):
        sub = polyphase.sub_kernel(rng.integers(-128, 128, size=(3, 3)), phase)
        u = winograd.G2_S2 @ sub @ winograd.G2_S2.T
        for a in range(4):
            for b in range(4):
                if (p and a == 3) or (q and b == 3):
                    tile = np.zeros((4, 4), dtype=np.int64)
                    tile[a, b] = 1
                    y = winograd.AT_S2 @ (u * (winograd.BT_S2 @ tile @ winograd.BT_S2.T)) @ winograd.AT_S2.T
                    assert not y.any(), (phase, a, b)


def test_sub_kernels_take_each_tap_once():
    g = np.arange(1, 10).reshape(3, 3)
    taps = sorted(int(v) for phase in range(4) for v in polyphase.sub_kernel(g, phase).ravel() if v)
    assert taps == list(range(1, 10))
    read = [sorted(int(v) - 1 for v in polyphase.sub_kernel(g, phase).ravel() if v) for phase in range(4)]
    assert read == [[0, 2, 6, 8], [1, 7], [3, 5], [4]]


# Descriptor
def s2_descriptor(**fields):
    return Descriptor(mode=spec.MODE_F2, stride2=1, **fields)


def test_derived_sizes():
    desc = s2_descriptor(pad=1, in_w=112, in_h=112, in_c=64, out_c=64, band_rows=2, strip_tiles=4)
    assert (desc.out_w, desc.out_h, desc.tile, desc.tc, desc.tr) == (56, 56, (3, 3), 19, 19)
    assert (desc.band_in_rows, desc.band_in_cols) == (13, 25)
    assert desc.regions(kept=False)["OUT0"][4:] == (6, 6)
    assert (desc.effective_w, desc.effective_h) == (112, 112)
    desc = s2_descriptor(in_w=114, in_h=4, in_c=1, out_c=1)
    assert (desc.out_w, desc.out_h, desc.effective_w, desc.effective_h) == (56, 1, 113, 3)
    assert desc.passes == 4 and dataclasses.replace(desc, stride2=0).passes == 1


def test_checks_three_and_five():
    desc = s2_descriptor(in_w=9, in_h=9, in_c=8, out_c=8, band_rows=1, blocks=1)
    desc.in_base1, desc.out_base0, desc.out_base1 = 1000, 2000, 3000
    desc.in_rp, desc.in_pp, desc.out_rp, desc.out_pp = 20, 200, 8, 100
    assert desc.check() == 0
    assert dataclasses.replace(desc, pool=spec.POOL_MAX).check() == spec.CHECK_POOL
    assert dataclasses.replace(desc, pool=spec.POOL_AVG).check() == spec.CHECK_POOL
    assert dataclasses.replace(desc, mode=spec.MODE_DIRECT, pool=spec.POOL_MAX, band_rows=2).check() == 0
    assert dataclasses.replace(desc, mode=spec.MODE_F4, fmt=spec.FMT_FP16).check() == spec.CHECK_STRIDE_MODE
    assert dataclasses.replace(desc, mode=spec.MODE_MATMUL, in_h=1).check() == spec.CHECK_STRIDE_MODE
    assert dataclasses.replace(desc, stride2=0, pool=spec.POOL_MAX, band_rows=2).check() == 0


def test_region_fit_counts_six_rows_per_tile_row():
    # A band of BAND_ROWS tile rows needs 6*BAND_ROWS + 1 input rows: one word short of the scratchpad fails
    desc = s2_descriptor(pad=1, in_w=30, in_h=60, in_c=8, out_c=8, band_rows=3, blocks=1)
    desc.in_rp, desc.out_rp = 16, 8
    rows = desc.band_in_rows
    assert rows == 19
    desc.out_base0, desc.out_base1 = 0, 100
    desc.in_base0 = 200
    desc.in_base1 = spec.SPAD_WORDS - (rows - 1) * desc.in_rp - desc.words_per_row(desc.band_in_cols)
    assert desc.check() == 0
    assert dataclasses.replace(desc, in_base1=desc.in_base1 + 1).check() == spec.CHECK_REGION_FIT


# INT8 layers
def random_int8_layers(count, seed):
    rng = np.random.default_rng(seed)
    for index in range(count):
        pad = index % 2
        out_w, out_h = int(rng.integers(1, 9)), int(rng.integers(1, 9))
        in_w = 2 * out_w + 1 - 2 * pad + int(rng.integers(0, 2))
        in_h = 2 * out_h + 1 - 2 * pad + int(rng.integers(0, 2))
        in_c, out_c = int(rng.integers(1, 21)), int(rng.integers(1, 11))
        desc = s2_descriptor(pad=pad, in_w=in_w, in_h=in_h, in_c=in_c, out_c=out_c)
        desc.zp_in = int(rng.choice([-128, 127, 0, int(rng.integers(-128, 128))]))
        desc.zp_out = int(rng.integers(-20, 21))
        desc.act = int(rng.integers(0, 4))
        desc.leaky_mult, desc.leaky_shift, desc.relu6_max = 3000, 14, 60
        assert (desc.out_w, desc.out_h) == (out_w, out_h)
        extreme = index % 3 == 0
        values = [-128, 127] if extreme else list(range(-128, 128))
        x = rng.choice(values, size=(desc.ib * 8, in_h, in_w)).astype(np.int64)
        raw = rng.choice(values, size=desc.ob * desc.ib * desc.pair_bytes).astype(np.int8).tobytes()
        records = bytearray()
        for _ in range(desc.ob * 8):
            records += np.array([int(rng.integers(-5000, 5000)), int(rng.integers(1 << 29, 1 << 31))], "<i4").tobytes()
            records += bytes([int(rng.integers(20, 31))]) + bytes(7)
        yield desc, x, raw, bytes(records)


def test_int8_layers_equal_direct_stride2():
    layers = 0
    for desc, x, raw, params in random_int8_layers(240, 24):
        direct = dataclasses.replace(desc, mode=spec.MODE_DIRECT)
        w = layer.split_weights(desc, raw)
        assert np.array_equal(winograd.s2_layer_acc(desc, x, w), layer.conv_acc(direct, x, w))
        assert np.array_equal(layer.run_layer(desc, x, raw, params), layer.run_layer(direct, x, raw, params))
        layers += 1
    assert layers == 240


def test_int8_layer_reads_the_zero_point_past_the_effective_image():
    # Pixels past the effective image are never read by a stored output, so any value there gives the same result
    for desc, x, raw, params in random_int8_layers(60, 25):
        changed = x.copy()
        changed[:, desc.effective_h :, :] = 77
        changed[:, :, desc.effective_w :] = -99
        assert np.array_equal(layer.run_layer(desc, x, raw, params), layer.run_layer(desc, changed, raw, params))


def test_int8_bounds_reached_and_not_exceeded():
    # Every weight -128 and every input -128 reaches |U| = 512, V = -512 and a product of 2^18
    desc = s2_descriptor(in_w=7, in_h=7, in_c=8192, out_c=1)
    x = np.full((8192, 7, 7), -128, dtype=np.int64)
    w = np.full((1, 8192, 3, 3), -128, dtype=np.int64)
    peaks = winograd.s2_transform_bounds(desc, x, w)
    assert peaks["u"] == 512 and peaks["v"] == 512 and peaks["product"] == 1 << 18
    assert peaks["m"] == 8192 * 512 * 1152 <= 1 << 33
    assert peaks["y"] < 2**36.2

    # Random extremes never go past the bounds, and V stays within 10 signed bits
    rng = np.random.default_rng(26)
    worst = dict.fromkeys(("u", "product", "m", "y"), 0)
    v_range = [0, 0]
    for _ in range(200):
        desc = s2_descriptor(pad=int(rng.integers(0, 2)), in_w=13, in_h=13, in_c=8, out_c=4)
        x = rng.choice([-128, 127], size=(8, 13, 13)).astype(np.int64)
        w = rng.choice([-128, 127], size=(4, 8, 3, 3)).astype(np.int64)
        peaks = winograd.s2_transform_bounds(desc, x, w)
        for key in worst:
            worst[key] = max(worst[key], peaks[key])
        tiles_y, tiles_x, rows, cols = polyphase.region_size(desc)
        padded = layer.pad_input(desc, x, rows, cols)
        for phase in range(4):
            v = np.einsum("ak,iyxkl,bl->iyxab", winograd.BT_S2, polyphase.phase_tiles(padded, tiles_y, tiles_x, phase),
                          winograd.BT_S2)
            v_range = [min(v_range[0], int(v.min())), max(v_range[1], int(v.max()))]
    assert worst["u"] <= 512 and worst["product"] <= 1 << 18
    assert worst["m"] <= 8 * 4 * (1 << 18) and worst["y"] <= 9 * worst["m"]
    assert -512 <= v_range[0] and v_range[1] <= 511
    assert v_range == [-512, 510]


def test_weight_sum_covers_each_raw_tap_once():
    rng = np.random.default_rng(27)
    desc = s2_descriptor(in_w=9, in_h=9, in_c=13, out_c=5)
    w = rng.integers(-128, 128, size=(5, 13, 3, 3))
    per_phase = sum(polyphase.sub_kernel(w, phase).sum(axis=(1, 2, 3)) for phase in range(4))
    assert np.array_equal(per_phase, layer.weight_sums(desc, w))


# FP16 layers
def nan_edge_layer(in_w, in_h, in_c, value):
    desc = s2_descriptor(fmt=spec.FMT_FP16, in_w=in_w, in_h=in_h, in_c=in_c, out_c=3)
    rng = np.random.default_rng(in_w * 100 + in_h)
    x16 = test_fp.random16(rng, (desc.ib * 8, in_h, in_w), scale=2.0)
    x16[:, in_h - 1, :] = value
    x16[:, :, in_w - 1] = value
    w16 = test_fp.random16(rng, (desc.out_c, in_c, 3, 3))
    return desc, x16, test_fp.weight_bytes(desc, w16), test_fp.param_bytes([0.0] * 8, [1.0] * 8)


EDGE_SIZES = [(4, 4, 1), (6, 4, 3), (8, 10, 9), (14, 12, 2), (20, 6, 17), (114, 4, 1)]


@pytest.mark.parametrize("value", [0x7E00, 0x7C00, 0xFC00], ids=["nan", "inf", "-inf"])
@pytest.mark.parametrize("in_w,in_h,in_c", EDGE_SIZES)
def test_fp16_special_edge_is_outside_the_effective_image(in_w, in_h, in_c, value):
    desc, x16, raw, params = nan_edge_layer(in_w, in_h, in_c, value)
    direct = dataclasses.replace(desc, mode=spec.MODE_DIRECT)
    finite = lambda out: (out[: desc.out_c] & 0x7C00) != 0x7C00  # noqa: E731
    winograd_out = fp_layer.run_fp16(desc, x16, raw, params)
    direct_out = fp_layer.run_fp16(direct, x16, raw, params)
    assert finite(direct_out).all()
    assert np.array_equal(finite(winograd_out), finite(direct_out))


class WholeImage(Descriptor):
    """A stride-2 Winograd descriptor whose loads read the whole image, to show the cut is needed."""

    @property
    def effective_w(self):
        return self.in_w

    @property
    def effective_h(self):
        return self.in_h


def test_fp16_whole_image_would_spread_the_edge_nan():
    spread = 0
    for in_w, in_h, in_c in EDGE_SIZES:
        desc, x16, raw, params = nan_edge_layer(in_w, in_h, in_c, 0x7E00)
        whole = WholeImage(**dataclasses.asdict(desc))
        fp_layer.SUMS_CACHE.clear()
        out = fp_layer.run_fp16(whole, x16, raw, params)
        fp_layer.SUMS_CACHE.clear()
        spread += int(np.count_nonzero(out[: desc.out_c] == 0x7E00))
    assert spread > 0


def zero_sign(left, right, negative_input):
    """Sign of an exact zero sum: -0 only when every read term, coefficient sign times input sign, is -0."""
    coefficient = np.einsum("ik,jl->ijkl", left, right)
    term_negative = (coefficient < 0) ^ negative_input[None, None]
    return np.all(np.where(coefficient != 0, term_negative, True), axis=(2, 3))


def test_fp16_forced_zero_counts_as_plus_zero():
    # Zeros of random signs around the forced zeros, which are read as +0 where their coefficient is nonzero
    rng = np.random.default_rng(28)
    differs = 0
    for _ in range(200):
        padded = np.where(rng.random((1, 7, 7)) < 0.5, 0x8000, 0).astype(np.uint16)
        for phase, (p, q) in enumerate(polyphase.PHASES):
            v = fp_layer.s2_input_transform(padded, 1, 1, phase)[0, 0, 0]
            negative = np.zeros((4, 4), dtype=bool)
            read = padded[0, p::2, q::2] == 0x8000
            negative[: read.shape[0], : read.shape[1]] = read
            forced = np.zeros((4, 4), dtype=bool)
            forced[3 if p else 4 :, :] = True
            forced[:, 3 if q else 4 :] = True
            read_all = zero_sign(winograd.BT_S2, winograd.BT_S2, negative | forced)
            assert np.all(v == 0)
            assert np.array_equal(np.signbit(v), zero_sign(winograd.BT_S2, winograd.BT_S2, negative & ~forced))
            differs += int(np.count_nonzero(np.signbit(v) != read_all))
    assert differs > 0


def test_fp16_padding_tap_counts_as_plus_zero():
    # Kernels of zeros of random signs: padding taps are read as +0 where their coefficient is nonzero
    rng = np.random.default_rng(29)
    differs = 0
    for _ in range(200):
        weights = np.where(rng.random((1, 1, 3, 3)) < 0.5, 0x8000, 0).astype(np.uint16)
        for phase, (p, q) in enumerate(polyphase.PHASES):
            u = fp_layer.s2_kernel_transform(weights, phase)[0, 0]
            padding = np.array([[2 * a + p > 2 or 2 * b + q > 2 for b in range(2)] for a in range(2)])
            negative = np.zeros((2, 2), dtype=bool)
            for a in range(2):
                for b in range(2):
                    if not padding[a, b]:
                        negative[a, b] = weights[0, 0, 2 * a + p, 2 * b + q] == 0x8000
            assert np.all(u == 0)
            assert np.array_equal(np.signbit(u), zero_sign(winograd.G2_S2, winograd.G2_S2, negative))
            differs += int(np.count_nonzero(np.signbit(u) != zero_sign(winograd.G2_S2, winograd.G2_S2, negative | padding)))
    assert differs > 0


# Bands and strips, computed from region-sized inputs as the block loads them
def band_strip_acc(desc, x, w, rows_short=0):
    """INT8 step 1 computed band by band and strip by strip from IN regions of the derived sizes.

    rows_short cuts that many rows off the end of every region, which are then read as ZP_IN.
    """
    rows, cols = desc.band_in_rows - rows_short, desc.band_in_cols
    acc = np.zeros((desc.out_c, desc.tr * 3, desc.tc * 3), dtype=np.int64)
    image = np.full((desc.in_c, desc.in_h + 2 + 6 * desc.tr, desc.in_w + 2 + 6 * desc.tc), desc.zp_in, dtype=np.int64)
    image[:, 1 : 1 + desc.effective_h, 1 : 1 + desc.effective_w] = x[: desc.in_c, : desc.effective_h, : desc.effective_w]
    for strip in range(desc.strips):
        first_col, last_col = desc.strip_tile_columns(strip)
        for band in range(desc.bands):
            first_row = band * desc.band_rows
            band_rows = min(desc.band_rows, desc.tr - first_row)
            top = 6 * first_row - desc.padding + 1
            left = 6 * first_col - desc.padding + 1
            region = np.full((desc.in_c, desc.band_in_rows + 1, cols + 1), desc.zp_in, dtype=np.int64)
            region[:, :rows, :cols] = image[:, top : top + rows, left : left + cols]
            m = np.zeros((desc.out_c, band_rows, last_col - first_col, 4, 4), dtype=np.int64)
            for phase in range(4):
                u = np.einsum("ak,oikl,bl->oiab", winograd.G2_S2, polyphase.sub_kernel(w, phase), winograd.G2_S2)
                d = polyphase.phase_tiles(region, band_rows, last_col - first_col, phase)
                v = np.einsum("ak,iyxkl,bl->iyxab", winograd.BT_S2, d, winograd.BT_S2)
                m += np.einsum("oiab,iyxab->oyxab", u, v)
            y4 = np.einsum("pa,oyxab,qb->oypxq", winograd.AT_S2, m, winograd.AT_S2)
            y = (y4 >> 2).reshape(desc.out_c, band_rows * 3, (last_col - first_col) * 3)
            acc[:, 3 * first_row : 3 * (first_row + band_rows), 3 * first_col : 3 * last_col] = y
    return acc[:, : desc.out_h, : desc.out_w]


def test_bands_and_strips_read_only_their_regions():
    rng = np.random.default_rng(30)
    short_differs = 0
    for index in range(40):
        pad = index % 2
        desc = s2_descriptor(pad=pad, in_w=int(rng.integers(3, 40)), in_h=int(rng.integers(3, 30)), in_c=3, out_c=2)
        desc.zp_in = int(rng.integers(-128, 128))
        desc.band_rows = int(rng.integers(1, desc.tr + 1))
        desc.strip_tiles = 2 * int(rng.integers(0, desc.tc // 2 + 1))
        assert desc.band_in_rows == 6 * desc.band_rows + 1
        assert desc.band_in_cols == 6 * desc.strip_width + 1
        x = rng.integers(-128, 128, size=(8, desc.in_h, desc.in_w))
        w = rng.integers(-128, 128, size=(2, 3, 3, 3))
        direct = layer.conv_acc(dataclasses.replace(desc, mode=spec.MODE_DIRECT), x, w)
        assert np.array_equal(band_strip_acc(desc, x, w), direct)
        short_differs += not np.array_equal(band_strip_acc(desc, x, w, rows_short=1), direct)
    assert short_differs > 0


# Generated cases, rechecked from their memory image by plain loops
GENERATED = {
    "s2_int8_pad": {"seed": 31, "layers": [
        {"mode": "f2", "stride2": 1, "pad": 1, "in": [15, 11, 7], "out_c": 6, "act": "relu", "res": 1, "zp_in": -128},
        {"mode": "f2", "stride2": 1, "in": [4, 3, 1], "out_c": 2, "zp_in": 127, "stream": 1, "blocks": 1}]},
    "s2_int8_strips_stream": {"seed": 32, "layers": [
        {"mode": "f2", "stride2": 1, "in": [26, 9, 12], "out_c": 5, "strip_tiles": 2, "stream": 1, "blocks": 2,
         "extreme_weights": True, "input_range": [-128, -128]}]},
    "s2_fp16_nan_edge": {"seed": 33, "layers": [
        {"mode": "f2", "stride2": 1, "fmt": "fp16", "in": [8, 6, 3], "out_c": 2, "act": "leaky",
         "fp_set": [["x", [c, 5, x], "7e00"] for c in range(3) for x in range(8)]
         + [["x", [c, y, 7], "7c00"] for c in range(3) for y in range(5)]}]},
}


@pytest.mark.parametrize("name", sorted(GENERATED))
def test_generated_cases_match_plain_loops(tmp_path, name):
    import gen_case
    import test_cases

    data = dict(GENERATED[name], description=name)
    generator = gen_case.Generator(name, data)
    generator.build()
    assert all(desc.winograd_s2 for desc in generator.descs)
    folder = gen_case.write_case(str(tmp_path), name, generator)[0]
    assert test_cases.recheck_case(folder) == len(data["layers"])
    if name == "s2_fp16_nan_edge":
        out = generator.case.layers[0][2]["out"]
        assert not np.any((out & 0x7C00) == 0x7C00)
