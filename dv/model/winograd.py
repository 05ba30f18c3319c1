"""Winograd transform matrices and a tiled INT8 F(2x2,3x3) layer."""
from fractions import Fraction

import numpy as np

from layer import pad_input
from polyphase import phase_tiles, region_size, sub_kernel

# F(2x2,3x3), G scaled by two for INT8
BT_F2 = np.array([[1, 0, -1, 0], [0, 1, 1, 0], [0, -1, 1, 0], [0, 1, 0, -1]], dtype=np.int64)
G2_F2 = np.array([[2, 0, 0], [1, 1, 1], [1, -1, 1], [0, 0, 2]], dtype=np.int64)
AT_F2 = np.array([[1, 1, 1, 0], [0, 1, -1, -1]], dtype=np.int64)

# F(4x4,3x3) from the points 0, 1, -1, 2, -2 and infinity
BT_F4 = np.array(
    [
        [4, 0, -5, 0, 1, 0],
        [0, -4, -4, 1, 1, 0],
        [0, 4, -4, -1, 1, 0],
        [0, -2, -1, 2, 1, 0],
        [0, 2, -1, -2, 1, 0],
        [0, 4, 0, -5, 0, 1],
    ],
    dtype=np.float64,
)
G_F4_FRACTIONS = (
    (Fraction(1, 4), Fraction(0), Fraction(0)),
    (Fraction(-1, 6), Fraction(-1, 6), Fraction(-1, 6)),
    (Fraction(-1, 6), Fraction(1, 6), Fraction(-1, 6)),
    (Fraction(1, 24), Fraction(1, 12), Fraction(1, 6)),
    (Fraction(1, 24), Fraction(-1, 12), Fraction(1, 6)),
    (Fraction(0), Fraction(0), Fraction(1)),
)
G_F4 = np.array([[float(v) for v in row] for row in G_F4_FRACTIONS], dtype=np.float64)
AT_F4 = np.array(
    [[1, 1, 1, 1, 1, 0], [0, 1, -1, 2, -2, 0], [0, 1, 1, 4, 4, 0], [0, 1, -1, 8, -8, 1]],
    dtype=np.float64,
)
F4_POINTS = (0, 1, -1, 2, -2, None)

# F(3x3,2x2) from the points 0, 1, -1 and infinity, for stride 2 on the polyphase components
BT_S2 = np.array([[1, 0, -1, 0], [0, 1, 1, 0], [0, -1, 1, 0], [0, -1, 0, 1]], dtype=np.int64)
G_S2_FRACTIONS = (
    (Fraction(1), Fraction(0)),
    (Fraction(1, 2), Fraction(1, 2)),
    (Fraction(1, 2), Fraction(-1, 2)),
    (Fraction(0), Fraction(1)),
)
G2_S2 = np.array([[2, 0], [1, 1], [1, -1], [0, 2]], dtype=np.int64)
AT_S2 = np.array([[1, 1, 1, 0], [0, 1, -1, 0], [0, 1, 1, 1]], dtype=np.int64)
S2_POINTS = (0, 1, -1, None)


def f2_tile_int8(d, g):
    """One 2x2 output of a 4x4 input tile d and 3x3 kernel g, exact, times 4 removed."""
    u = G2_F2 @ g @ G2_F2.T
    v = BT_F2 @ d @ BT_F2.T
    m = u * v
    y4 = AT_F2 @ m @ AT_F2.T
    assert np.all(y4 % 4 == 0), "output transform left a remainder"
    return y4 >> 2


def f2_layer_acc(desc, x, w):
    """Step 1 of a stride-1 3x3 layer through INT8 F(2x2): int64 [OUT_C, OUT_H, OUT_W].

    Tiles cover whole 2x2 outputs, partial right and bottom tiles are computed from padding.
    """
    oh, ow = desc.out_h, desc.out_w
    tiles_y, tiles_x = -(-oh // 2), -(-ow // 2)
    padded = pad_input(desc, x[: desc.in_c].astype(np.int64), tiles_y * 2 + 2, tiles_x * 2 + 2)
    u = np.einsum("ak,oikl,bl->oiab", G2_F2, w, G2_F2)
    acc = np.zeros((desc.out_c, tiles_y * 2, tiles_x * 2), dtype=np.int64)
    for ty in range(tiles_y):
        for tx in range(tiles_x):
            d = padded[:, 2 * ty : 2 * ty + 4, 2 * tx : 2 * tx + 4]
            v = np.einsum("ak,ikl,bl->iab", BT_F2, d, BT_F2)
            m = np.einsum("oiab,iab->oab", u, v)
            y4 = np.einsum("pa,oab,qb->opq", AT_F2, m, AT_F2)
            assert np.all(y4 % 4 == 0), "output transform left a remainder"
            acc[:, 2 * ty : 2 * ty + 2, 2 * tx : 2 * tx + 2] = y4 >> 2
    return acc[:, :oh, :ow]


def f4_tile_float(d, g):
    """4x4 output of a 6x6 tile d and 3x3 kernel g in float64."""
    u = G_F4 @ g @ G_F4.T
    v = BT_F4 @ d @ BT_F4.T
    return AT_F4 @ (u * v) @ AT_F4.T


def interpolation_rows(points):
    """Vandermonde rows [1, p, p^2] for the finite points, [0, 0, 1] for infinity."""
    rows = []
    for point in points:
        rows.append((0, 0, 1) if point is None else (1, point, point * point))
    return rows


def s2_tile_int8(d, g):
    """3x3 output of one 7x7 input window d (stride 2) and a 3x3 kernel g through four F(3x3,2x2) phases."""
    m = np.zeros((4, 4), dtype=np.int64)
    padded = d[None].astype(np.int64)
    for phase in range(4):
        tile = phase_tiles(padded, 1, 1, phase)[0, 0, 0]
        u = G2_S2 @ sub_kernel(g, phase) @ G2_S2.T
        m += u * (BT_S2 @ tile @ BT_S2.T)
    y4 = AT_S2 @ m @ AT_S2.T
    assert np.all(y4 % 4 == 0), "output transform left a remainder"
    return y4 >> 2


def s2_layer_acc(desc, x, w):
    """Step 1 of a stride-2 3x3 layer through INT8 F(3x3,2x2) phases: int64 [OUT_C, OUT_H, OUT_W].

    Pixels at or beyond the effective image read as ZP_IN. Tiles cover whole 3x3 outputs and those
    beyond OUT_W and OUT_H are computed and cut off.
    """
    tiles_y, tiles_x, rows, cols = region_size(desc)
    image = x[: desc.in_c, : desc.effective_h, : desc.effective_w].astype(np.int64)
    padded = pad_input(desc, image, rows, cols)
    m = np.zeros((desc.out_c, tiles_y, tiles_x, 4, 4), dtype=np.int64)
    for phase in range(4):
        u = np.einsum("ak,oikl,bl->oiab", G2_S2, sub_kernel(w, phase), G2_S2)
        v = np.einsum("ak,iyxkl,bl->iyxab", BT_S2, phase_tiles(padded, tiles_y, tiles_x, phase), BT_S2)
        m += np.einsum("oiab,iyxab->oyxab", u, v)
    y4 = np.einsum("pa,oyxab,qb->oypxq", AT_S2, m, AT_S2)
    assert np.all(y4 % 4 == 0), "output transform left a remainder"
    acc = (y4 >> 2).reshape(desc.out_c, tiles_y * 3, tiles_x * 3)
    return acc[:, : desc.out_h, : desc.out_w]


def s2_transform_bounds(desc, x, w):
    """Largest |U|, |V|, |U*V|, |M| and |A'^T M A'| of an INT8 stride-2 Winograd layer."""
    tiles_y, tiles_x, rows, cols = region_size(desc)
    image = x[: desc.in_c, : desc.effective_h, : desc.effective_w].astype(np.int64)
    padded = pad_input(desc, image, rows, cols)
    m = np.zeros((desc.out_c, tiles_y, tiles_x, 4, 4), dtype=np.int64)
    peaks = dict.fromkeys(("u", "v", "product", "m", "y"), 0)
    for phase in range(4):
        u = np.einsum("ak,oikl,bl->oiab", G2_S2, sub_kernel(w, phase), G2_S2)
        v = np.einsum("ak,iyxkl,bl->iyxab", BT_S2, phase_tiles(padded, tiles_y, tiles_x, phase), BT_S2)
        products = u[:, :, None, None] * v[None]
        peaks["u"] = max(peaks["u"], int(np.abs(u).max()))
        peaks["v"] = max(peaks["v"], int(np.abs(v).max()))
        peaks["product"] = max(peaks["product"], int(np.abs(products).max()))
        m += products.sum(axis=1)
        peaks["m"] = max(peaks["m"], int(np.abs(m).max()))
    y4 = np.einsum("pa,oyxab,qb->oypxq", AT_S2, m, AT_S2)
    peaks["y"] = int(np.abs(y4).max())
    return peaks
