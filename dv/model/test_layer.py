"""Vectorised INT8 layer against the plain-loop reference."""
import numpy as np
import pytest

import layer
import memimage
import scalar_ref
import spec
from descriptor import Descriptor


def random_layer(rng, mode, **fields):
    desc = Descriptor(mode=mode, **fields)
    x = rng.integers(-128, 128, size=(desc.ib * 8, desc.in_h, desc.in_w))
    pairs = desc.ob if mode == spec.MODE_DEPTHWISE else desc.ob * desc.ib
    raw = bytearray(rng.integers(-128, 128, size=pairs * desc.pair_bytes).astype(np.int8).tobytes())
    if mode == spec.MODE_DEPTHWISE:
        for block in range(desc.ob):
            raw[block * 96 + 72 : block * 96 + 96] = bytes(24)
    records = bytearray()
    for _ in range(desc.ob * 8):
        shift = int(rng.integers(0, 40))
        records += np.array([rng.integers(-50000, 50000), rng.integers(-(1 << 31), 1 << 31)], dtype="<i4").tobytes()
        records += bytes([shift]) + bytes(7)
    res = rng.integers(-128, 128, size=(desc.ob * 8, desc.out_h, desc.out_w)) if desc.res else None
    return desc, x, bytes(raw), bytes(records), res


def scalar_output(desc, x, raw, records, res):
    memory = memimage.Memory()
    desc.in_addr, desc.in_row_pitch, desc.in_plane_pitch = 0x1003, desc.in_w * 8 + 5, 0x10000
    desc.wgt_addr, desc.par_addr = 0x200000, 0x300000
    desc.res_addr, desc.res_row_pitch, desc.res_plane_pitch = 0x400001, desc.out_w * 8, 0x10000
    memimage.write_tensor(memory, desc.in_addr, desc.in_row_pitch, desc.in_plane_pitch, x)
    memory.write(desc.wgt_addr, raw)
    memory.write(desc.par_addr, records)
    if res is not None:
        memimage.write_tensor(memory, desc.res_addr, desc.res_row_pitch, desc.res_plane_pitch, res)
    accessors = scalar_ref.from_memory(desc, memory.read)
    return np.array(scalar_ref.layer(desc, *accessors), dtype=np.int64)


CASES = [
    (spec.MODE_DIRECT, dict(in_w=7, in_h=5, in_c=11, out_c=10, pad=1, zp_in=13)),
    (spec.MODE_DIRECT, dict(in_w=8, in_h=7, in_c=3, out_c=5, stride2=1, zp_in=-9, act=1)),
    (spec.MODE_DIRECT, dict(in_w=9, in_h=6, in_c=4, out_c=3, stride2=1, pad=1, act=2, relu6_max=40)),
    (spec.MODE_F2, dict(in_w=6, in_h=6, in_c=5, out_c=4, pad=1, act=3, leaky_mult=9000, leaky_shift=16)),
    (spec.MODE_DEPTHWISE, dict(in_w=6, in_h=5, in_c=12, out_c=12, pad=1, zp_in=100, pool=1)),
    (spec.MODE_DEPTHWISE, dict(in_w=7, in_h=7, in_c=9, out_c=9, stride2=1, pool=2)),
    (spec.MODE_1X1, dict(in_w=5, in_h=4, in_c=20, out_c=9, zp_in=-128, res=1, res_mult=-700000, res_shift=22)),
    (spec.MODE_1X1, dict(in_w=9, in_h=5, in_c=13, out_c=3, stride2=1, zp_out=-20)),
    (spec.MODE_MATMUL, dict(in_w=11, in_h=1, in_c=17, out_c=12, zp_in=3, zp_out=5, act=1)),
    (spec.MODE_DIRECT, dict(in_w=4, in_h=4, in_c=8, out_c=8, pad=1, pool=2, res=1, res_mult=3 << 20, res_shift=63)),
]


@pytest.mark.parametrize("mode,fields", CASES)
def test_vectorised_matches_plain_loops(mode, fields):
    rng = np.random.default_rng(mode * 31 + len(fields))
    desc, x, raw, records, res = random_layer(rng, mode, **fields)
    got = layer.run_int8(desc, x, raw, records, res)
    expected = scalar_output(desc, x, raw, records, res)
    assert np.array_equal(got[: desc.out_c], expected)
    assert not got[desc.out_c :].any()


def test_unused_input_lanes_are_ignored():
    rng = np.random.default_rng(3)
    desc, x, raw, records, _ = random_layer(rng, spec.MODE_DIRECT, in_w=5, in_h=5, in_c=3, out_c=4, pad=1)
    first = layer.run_int8(desc, x, raw, records)
    x[3:] = rng.integers(-128, 128, size=x[3:].shape)
    raw = bytearray(raw)
    for o in range(8):
        for i in range(3, 8):
            raw[(o * 8 + i) * 9 : (o * 8 + i) * 9 + 9] = rng.integers(0, 256, size=9, dtype=np.uint8).tobytes()
    assert np.array_equal(first, layer.run_int8(desc, x, bytes(raw), records))


def test_requantisation_edges():
    desc = Descriptor(mode=spec.MODE_1X1, in_w=1, in_h=1, in_c=1, out_c=1)
    params = (np.array([0]), np.array([-(1 << 31)]), np.array([63]))
    for acc, expected in ((-(1 << 31), 1), ((1 << 31) - 1, 0), (-(1 << 30), 0), (1, 0), (0, 0)):
        q = layer.postprocess_int8(desc, np.array([[[acc]]]), np.array([0]), params)
        product = max(min(acc, (1 << 31) - 1), -(1 << 31)) * -(1 << 31)
        assert q[0, 0, 0] == max(-128, min(127, (product + (1 << 62)) >> 63)) == expected


def test_rounding_is_half_up():
    desc = Descriptor(mode=spec.MODE_1X1, in_w=1, in_h=1, in_c=1, out_c=1)
    params = (np.array([0]), np.array([1]), np.array([1]))
    values = np.array([[[-3, -2, -1, 1, 2, 3]]])
    q = layer.postprocess_int8(desc, values, np.array([0]), params)
    assert list(q[0, 0]) == [-1, -1, 0, 1, 1, 2]
