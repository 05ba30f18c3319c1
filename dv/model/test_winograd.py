"""Winograd matrices against direct convolution."""
from fractions import Fraction

import numpy as np
import pytest

import layer
import winograd
from descriptor import Descriptor


def direct_tile(d, g, out):
    return np.array(
        [[np.sum(d[y : y + 3, x : x + 3] * g) for x in range(out)] for y in range(out)], dtype=d.dtype
    )


def test_f2_int8_equals_direct_on_random_tiles():
    rng = np.random.default_rng(7)
    for _ in range(4000):
        d = rng.integers(-128, 128, size=(4, 4)).astype(np.int64)
        g = rng.integers(-128, 128, size=(3, 3)).astype(np.int64)
        assert np.array_equal(winograd.f2_tile_int8(d, g), direct_tile(d, g, 2))


def test_f2_int8_equals_direct_on_extreme_tiles():
    rng = np.random.default_rng(8)
    for _ in range(2000):
        d = rng.choice([-128, 127, 0, -1], size=(4, 4)).astype(np.int64)
        g = rng.choice([-128, 127, -127, 1], size=(3, 3)).astype(np.int64)
        assert np.array_equal(winograd.f2_tile_int8(d, g), direct_tile(d, g, 2))


def test_f2_int8_operand_bounds():
    corners = np.array([-128, 127])
    worst_u = 0
    worst_v = 0
    rng = np.random.default_rng(9)
    for _ in range(3000):
        g = rng.choice(corners, size=(3, 3))
        d = rng.choice(corners, size=(4, 4))
        worst_u = max(worst_u, np.abs(winograd.G2_F2 @ g @ winograd.G2_F2.T).max())
        worst_v = max(worst_v, np.abs(winograd.BT_F2 @ d @ winograd.BT_F2.T).max())
    assert worst_u <= 1152
    assert worst_v <= 512


def test_f4_reproduces_direct_in_float64():
    rng = np.random.default_rng(10)
    for _ in range(2000):
        d = rng.uniform(-1, 1, size=(6, 6))
        g = rng.uniform(-1, 1, size=(3, 3))
        expected = direct_tile(d, g, 4)
        got = winograd.f4_tile_float(d, g)
        assert np.allclose(got, expected, rtol=0, atol=1e-12)


def exact(matrix):
    return [[Fraction(v) for v in row] for row in matrix]


def matmul(a, b):
    return [[sum(a[i][k] * b[k][j] for k in range(len(b))) for j in range(len(b[0]))] for i in range(len(a))]


def transpose(a):
    return [list(row) for row in zip(*a)]


def test_f4_exact_on_every_basis_pair():
    bt = exact(winograd.BT_F4.astype(int))
    at = exact(winograd.AT_F4.astype(int))
    g_matrix = [list(row) for row in winograd.G_F4_FRACTIONS]
    for a in range(6):
        for b in range(6):
            d = [[Fraction(int(i == a and j == b)) for j in range(6)] for i in range(6)]
            v = matmul(matmul(bt, d), transpose(bt))
            for k in range(3):
                for m in range(3):
                    g = [[Fraction(int(i == k and j == m)) for j in range(3)] for i in range(3)]
                    u = matmul(matmul(g_matrix, g), transpose(g_matrix))
                    product = [[u[i][j] * v[i][j] for j in range(6)] for i in range(6)]
                    y = matmul(matmul(at, product), transpose(at))
                    for p in range(4):
                        for q in range(4):
                            assert y[p][q] == int(a == p + k and b == q + m)


def test_f4_matrices_come_from_the_points():
    rows = winograd.interpolation_rows(winograd.F4_POINTS)
    for column, point in enumerate(winograd.F4_POINTS):
        powers = [0, 0, 0, 1] if point is None else [point**n for n in range(4)]
        assert list(winograd.AT_F4[:, column]) == powers
        g_row = winograd.G_F4_FRACTIONS[column]
        scale = g_row[2] if point is None else g_row[0]
        assert scale != 0
        assert [Fraction(v) * scale for v in rows[column]] == list(g_row)


LAYERS = [
    ((9, 7, 5, 6), 0),
    ((9, 7, 5, 6), 1),
    ((1, 1, 3, 2), 1),
    ((16, 3, 13, 9), 0),
    ((16, 3, 13, 9), 1),
    ((2, 5, 8, 8), 1),
    ((6, 6, 1, 1), 0),
    ((6, 6, 1, 1), 1),
]


@pytest.mark.parametrize("shape,pad", LAYERS)
def test_f2_layer_equals_direct_layer(shape, pad):
    width, height, in_c, out_c = shape
    rng = np.random.default_rng(width * 100 + height * 10 + in_c + pad)
    desc = Descriptor(mode=1, pad=pad, in_w=width, in_h=height, in_c=in_c, out_c=out_c, zp_in=-37)
    x = rng.integers(-128, 128, size=(desc.ib * 8, height, width))
    w = rng.integers(-128, 128, size=(out_c, in_c, 3, 3)).astype(np.int64)
    assert np.array_equal(winograd.f2_layer_acc(desc, x, w), layer.conv_acc(desc, x, w))
