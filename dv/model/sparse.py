"""Sparse Winograd-domain weights"""
import numpy as np

import spec
from layer import pad_input
from winograd import AT_F2, BT_F2, G2_F2

POSITIONS = 16
WSUM_POSITION = 5
ACC_MIN = -(1 << 35)
ACC_MAX = (1 << 35) - 1
VALUE_MIN = -(1 << (spec.SPARSE_VALUE_BITS - 1))
VALUE_MAX = (1 << (spec.SPARSE_VALUE_BITS - 1)) - 1


def pack_set(values, selects):
    """One 1,664-byte set from values and select bits [position, output lane, input lane]."""
    values = np.asarray(values, dtype=np.int64).reshape(POSITIONS, spec.LANES * spec.LANES)
    selects = np.asarray(selects, dtype=np.uint8).reshape(-1)
    if values.min() < VALUE_MIN or values.max() > VALUE_MAX:
        raise ValueError("a sparse value lies outside 12 signed bits")
    if np.any(selects > 1):
        raise ValueError("a select is a single bit")

    # Pack two 12-bit fields into three little-endian bytes
    fields = (values & 0xFFF).reshape(POSITIONS, -1, 2)
    pairs = fields[:, :, 0] | (fields[:, :, 1] << 12)
    triples = np.stack([pairs & 0xFF, (pairs >> 8) & 0xFF, pairs >> 16], axis=-1).astype(np.uint8)
    data = np.packbits(selects, bitorder="little").tobytes() + triples.reshape(-1).tobytes()
    assert len(data) == spec.SPARSE_SET_BYTES
    return data


def unpack_set(data):
    """Values and select bits [position, output lane, input lane] of one set."""
    data = np.frombuffer(bytes(data), dtype=np.uint8)
    if data.size != spec.SPARSE_SET_BYTES:
        raise ValueError("a sparse set is 1,664 bytes")
    shape = (POSITIONS, spec.LANES, spec.LANES)
    selects = np.unpackbits(data[: spec.SPARSE_SELECT_BYTES], bitorder="little").astype(np.int64).reshape(shape)
    triples = data[spec.SPARSE_SELECT_BYTES :].astype(np.int64).reshape(POSITIONS, -1, 3)
    pairs = triples[:, :, 0] | (triples[:, :, 1] << 8) | (triples[:, :, 2] << 16)
    fields = np.stack([pairs & 0xFFF, pairs >> 12], axis=-1).reshape(shape)
    values = np.where(fields >= 1 << 11, fields - (1 << 12), fields)
    return values, selects


def pack_sets(values, selects):
    """Sets [OB, NP, 16, 8, 8] in memory order, set (ob, j) at (ob*NP + j)*1,664."""
    values = np.asarray(values)
    selects = np.asarray(selects)
    out = bytearray()
    for ob in range(values.shape[0]):
        for pair in range(values.shape[1]):
            out += pack_set(values[ob, pair], selects[ob, pair])
    return bytes(out)


def split_sets(desc, raw):
    """Values and selects [OB, NP, 16, 8, 8] of a layer's weight bytes."""
    shape = (desc.ob, desc.input_pairs, POSITIONS, spec.LANES, spec.LANES)
    values = np.zeros(shape, dtype=np.int64)
    selects = np.zeros(shape, dtype=np.int64)
    size = spec.SPARSE_SET_BYTES
    for ob in range(desc.ob):
        for pair in range(desc.input_pairs):
            start = (ob * desc.input_pairs + pair) * size
            values[ob, pair], selects[ob, pair] = unpack_set(raw[start : start + size])
    return values, selects


def sets_from_dense(desc, raw):
    """Sets of a dense 3x3 kernel array whose odd input blocks are zero: u = (2G) g (2G)^T of block 2j, selects clear.

    Every lane is transformed, the lanes at or beyond IN_C included, because the block must leave them out.
    """
    lanes = spec.LANES
    data = np.frombuffer(bytes(raw), dtype=np.int8).astype(np.int64)
    blocks = data.reshape(desc.ob, desc.ib, lanes, lanes, 3, 3)
    if np.any(blocks[:, 1::2]):
        raise ValueError("a dense kernel with a nonzero odd input block has no selects-clear sets")
    u = np.einsum("ak,ejoikl,bl->ejaboi", G2_F2, blocks[:, 0::2], G2_F2)
    values = u.reshape(desc.ob, desc.input_pairs, POSITIONS, lanes, lanes)
    return values, np.zeros_like(values)


def input_tiles(desc, x):
    """V = B^T d B of every lane of NP pairs [NP*16, tiles y, tiles x, 16]; lanes at or beyond IN_C are 0."""
    tiles_y, tiles_x = -(-desc.out_h // 2), -(-desc.out_w // 2)
    padded = pad_input(desc, x[: desc.in_c].astype(np.int64), 2 * tiles_y + 2, 2 * tiles_x + 2)
    lanes = np.zeros((desc.input_pairs * 2 * spec.LANES,) + padded.shape[1:], dtype=np.int64)
    lanes[: desc.in_c] = padded
    windows = np.lib.stride_tricks.sliding_window_view(lanes, (4, 4), axis=(1, 2))[:, ::2, ::2]
    v = np.einsum("ak,cyxkl,bl->cyxab", BT_F2, windows, BT_F2)
    return v.reshape(v.shape[:3] + (POSITIONS,))


def select_products(desc, v, values, selects):
    """M [OB*8, tiles y, tiles x, 16]: per position the products of each entry with the lane its select names."""
    halves = v.reshape((desc.input_pairs, 2, spec.LANES) + v.shape[1:])
    first = values * (1 - selects)
    second = values * selects
    m = np.einsum("ejpok,jkyxp->eoyxp", first, halves[:, 0]) + np.einsum("ejpok,jkyxp->eoyxp", second, halves[:, 1])
    return m.reshape((desc.ob * spec.LANES,) + m.shape[2:])


def output_transform(m):
    """A^T M A of M [channels, tiles y, tiles x, 16], without the division by 4: [channels, 2*ty, 2*tx]."""
    channels, tiles_y, tiles_x, _ = m.shape
    y = np.einsum("pa,oyxab,qb->oypxq", AT_F2, m.reshape(channels, tiles_y, tiles_x, 4, 4), AT_F2)
    return y.reshape(channels, 2 * tiles_y, 2 * tiles_x)


def fit_36(values, name, place):
    """Raise at the first value outside the signed 36-bit range, named by place(index)."""
    outside = (values < ACC_MIN) | (values > ACC_MAX)
    if outside.any():
        index = tuple(int(i) for i in np.argwhere(outside)[0])
        raise OverflowError(f"{place(index)}: {name} = {int(values[index])} leaves the signed 36-bit range")
    return values


def accumulate(m):
    """A^T M A of M [channels, tiles y, tiles x, 16], with M and A^T M A inside the signed 36-bit range.

    The specification bounds both for every legal layer and states no saturation, so a value
    outside the range raises instead of being clamped.
    """

    def entry(index):
        channel, tile_y, tile_x, position = index
        return f"output channel {channel}, tile ({tile_y}, {tile_x}), position {position}"

    def pixel(index):
        channel, row, column = index
        return f"output channel {channel}, tile ({row // 2}, {column // 2}), pixel ({row % 2}, {column % 2})"

    fit_36(m, "M", entry)
    return fit_36(output_transform(m), "A^T M A", pixel)


def weight_sums(desc, values, selects):
    """wsum [OB*8]: u of position (1, 1) over every set whose selected channel lies below IN_C."""
    pairs = np.arange(desc.input_pairs)[None, :, None, None]
    lanes = np.arange(spec.LANES)[None, None, None, :]
    channel = spec.LANES * (2 * pairs + selects[:, :, WSUM_POSITION]) + lanes
    inside = channel < desc.in_c
    sums = np.where(inside, values[:, :, WSUM_POSITION], 0).sum(axis=(1, 3))
    return sums.reshape(-1)


def layer_acc(desc, x, raw):
    """SPARSE steps 1 and 2 and the weight sum of step 3: (acc [OUT_C, OUT_H, OUT_W], wsum [OUT_C])."""
    values, selects = split_sets(desc, raw)
    m = select_products(desc, input_tiles(desc, x), values, selects)
    acc = accumulate(m)[: desc.out_c, : desc.out_h, : desc.out_w]
    return acc, weight_sums(desc, values, selects)[: desc.out_c]


def transform_bounds(desc, x, raw):
    """Largest |u|, |V|, |u*V|, |M|, |A^T M A| and |wsum| of a SPARSE layer, without the range checks."""
    values, selects = split_sets(desc, raw)
    v = input_tiles(desc, x)
    halves = v.reshape((desc.input_pairs, 2, spec.LANES) + v.shape[1:])
    products = 0
    for half, mask in ((0, 1 - selects), (1, selects)):
        chosen = np.einsum("ejpok,jkyxp->ejokyxp", values * mask, halves[:, half])
        products = max(products, int(np.abs(chosen).max()))
    m = select_products(desc, v, values, selects)
    return {
        "u": int(np.abs(values).max()),
        "v": int(np.abs(v).max()),
        "product": products,
        "m": int(np.abs(m).max()),
        "y": int(np.abs(output_transform(m)).max()),
        "wsum": int(np.abs(weight_sums(desc, values, selects)).max()),
    }
