"""Polyphase split of stride-2 Winograd: phase tiles and sub-kernels."""
import numpy as np

# Phase ph = 2p + q reads rows of parity p and columns of parity q
PHASES = ((0, 0), (0, 1), (1, 0), (1, 1))


def sub_kernel(g, phase):
    """2x2 sub-kernel g_ph[a][b] = g[2a+p][2b+q] of kernels [..., 3, 3], zero past the kernel."""
    p, q = PHASES[phase]
    sub = np.zeros(g.shape[:-2] + (2, 2), dtype=g.dtype)
    rows = len(range(p, 3, 2))
    cols = len(range(q, 3, 2))
    sub[..., :rows, :cols] = g[..., p::2, q::2]
    return sub


def phase_tiles(padded, tiles_y, tiles_x, phase, fill=0):
    """4x4 phase tiles [C, TR, TC, 4, 4] of a padded region: pixel (6ti + p + 2a, 6tj + q + 2b).

    With p = 1 the row a = 3 and with q = 1 the column b = 3 are not read and hold fill.
    """
    p, q = PHASES[phase]
    rows = 6 * np.arange(tiles_y)[:, None] + p + 2 * np.arange(4)[None, :]
    cols = 6 * np.arange(tiles_x)[:, None] + q + 2 * np.arange(4)[None, :]
    # Clip the forced row and column, which can lie one past the region
    rows = np.minimum(rows, padded.shape[1] - 1)
    cols = np.minimum(cols, padded.shape[2] - 1)
    tiles = padded[:, rows[:, None, :, None], cols[None, :, None, :]].copy()
    if p:
        tiles[..., 3, :] = fill
    if q:
        tiles[..., :, 3] = fill
    return tiles


def region_size(desc):
    """Rows and columns of the padded input that whole 3x3 tiles span: 6*TR + 1 by 6*TC + 1."""
    tiles_y, tiles_x = -(-desc.out_h // 3), -(-desc.out_w // 3)
    return tiles_y, tiles_x, 6 * tiles_y + 1, 6 * tiles_x + 1
