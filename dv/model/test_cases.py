"""Case generation: determinism, registration and an independent recheck of the expected bytes."""
import copy
import filecmp
import glob
import os
import re

import pytest

import numpy as np

import fp_layer
import gen_case
import layer
import memimage
import scalar_fp
import scalar_ref
import scalar_sparse
import spec
import test_fp
from descriptor import Descriptor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CASE_FILES = sorted(glob.glob(os.path.join(ROOT, "dv", "tests", "cases", "*.json")))


def all_cases():
    for path in CASE_FILES:
        yield from gen_case.cases_of(path)


def generate(folder, name, data):
    generator = gen_case.Generator(name, data)
    generator.build()
    return gen_case.write_case(str(folder), name, generator)[0]


def test_case_files_exist():
    assert len(CASE_FILES) > 50


def test_every_case_is_registered_once():
    names = [name for name, _ in all_cases()]
    registered = []
    with open(os.path.join(ROOT, "dv", "tests", "tests.list")) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                fields = [field.strip() for field in line.split("|")]
                assert fields[1:4] == ["dv/tb/tb_top.f", "tb_top", "pnp_top"]
                assert fields[5] == f"+case=build/cases/{fields[0]}"
                registered.append(fields[0])
    assert sorted(registered) == sorted(names)


EXPECTED_TEXT = {}


@pytest.mark.parametrize("name,data", list(all_cases()), ids=[name for name, _ in all_cases()])
def test_generation_is_deterministic(tmp_path, name, data):
    first = generate(tmp_path / "a", name, data)
    second = generate(tmp_path / "b", name, data)
    for file in ("mem.hex", "script.txt", "expect.hex"):
        assert filecmp.cmp(os.path.join(first, file), os.path.join(second, file), shallow=False)
    with open(os.path.join(first, "expect.hex")) as handle:
        EXPECTED_TEXT[name] = handle.read()


CASE_NAMES = {name for name, _ in all_cases()}
TWINS = [(name, name + "_f2") for name, data in all_cases() if data.get("f2_twin") and name + "_f2" in CASE_NAMES]


@pytest.mark.parametrize("direct,twin", TWINS, ids=[twin for _, twin in TWINS])
def test_twin_expects_the_direct_bytes(tmp_path, direct, twin):
    """An F(2x2) twin runs its INT8 layers in Winograd, stride 2 included, and must write what direct mode writes."""
    cases = dict(all_cases())
    assert all(item.get("fmt", "int8") == "int8" for item in cases[twin].get("layers", []))
    texts = []
    for name in (direct, twin):
        if name not in EXPECTED_TEXT:
            with open(os.path.join(generate(tmp_path, name, cases[name]), "expect.hex")) as handle:
                EXPECTED_TEXT[name] = handle.read()
        texts.append(EXPECTED_TEXT[name])
    assert texts[0] and texts[0] == texts[1]


SPARSE_TWINS = [(name, data["twin_of"]) for name, data in all_cases() if data.get("twin_of")]


@pytest.mark.parametrize("twin,base", SPARSE_TWINS, ids=[twin for twin, _ in SPARSE_TWINS])
def test_sparse_twin_expects_the_dense_bytes(tmp_path, twin, base):
    """A SPARSE twin takes sets made from the dense kernels of its base case and must write the same bytes."""
    cases = dict(all_cases())
    assert any(item.get("sparse") for item in cases[twin]["layers"])
    texts = []
    for name in (base, twin):
        if name not in EXPECTED_TEXT:
            with open(os.path.join(generate(tmp_path, name, cases[name]), "expect.hex")) as handle:
                EXPECTED_TEXT[name] = handle.read()
        texts.append(EXPECTED_TEXT[name])
    assert texts[0] and texts[0] == texts[1]


def load_mem(folder):
    memory = memimage.Memory()
    with open(os.path.join(folder, "mem.hex")) as handle:
        for line in handle:
            _, addr, data = line.split()
            assert int(addr, 16) % 32 == 0 and len(data) == 64
            memory.write(int(addr, 16), bytes(reversed(bytes.fromhex(data))))
    return memory


def load_expect(folder):
    expected = {}
    with open(os.path.join(folder, "expect.hex")) as handle:
        for line in handle:
            _, addr, data = line.split()
            for offset, value in enumerate(bytes.fromhex(data)):
                assert int(addr, 16) + offset not in expected
                expected[int(addr, 16) + offset] = value
    return expected


def macs(desc):
    per_pixel = (1 if desc.mode == spec.MODE_DEPTHWISE else desc.in_c) * desc.kernel**2
    return desc.out_w * desc.out_h * desc.out_c * per_pixel


SMALL = [
    (name, data)
    for name, data in all_cases()
    if data.get("flow", "run") == "run" and not data.get("random_layers") and "measure" not in name
]


@pytest.mark.parametrize("name,data", SMALL, ids=[name for name, _ in SMALL])
def test_expected_bytes_match_plain_loops(tmp_path, name, data):
    """Decode the ring from mem.hex and script.txt alone and recompute each memory-to-memory layer."""
    CHECKED[name] = recheck_case(generate(tmp_path, name, data))


def recheck_case(folder):
    """Recompute the memory-to-memory layers of a case folder; returns how many were checked."""
    memory = load_mem(folder)
    expected = load_expect(folder)
    script = open(os.path.join(folder, "script.txt")).read()
    base_lo = int(re.search(r"^apb_write 00c (\w+)", script, re.M).group(1), 16)
    base_hi = int(re.search(r"^apb_write 010 (\w+)", script, re.M).group(1), 16)
    count = int(re.search(r"^apb_write 018 (\w+)", script, re.M).group(1), 16)
    ring = (base_hi << 32) | base_lo
    covered = set()
    checked = 0
    for index in range(count):
        desc = Descriptor.unpack(memory.read(ring + 128 * index, 128))
        assert desc.check() == 0
        pixel_bytes = 16 if desc.fmt else 8
        rows = list(
            memimage.tensor_rows(
                desc.out_addr, desc.out_row_pitch, desc.out_plane_pitch, desc.ob, desc.final_h, desc.final_w, pixel_bytes
            )
        )
        if desc.dst_spad:
            continue
        for addr, length in rows:
            covered.update(range(addr, addr + length))
        if desc.fmt == spec.FMT_FP16:
            if not desc.src_spad and macs(desc) <= 60000:
                check_fp16(desc, memory, expected)
                checked += 1
            continue
        if desc.src_spad or macs(desc) > 60000:
            continue
        if desc.sparse:
            q = scalar_sparse.layer(desc, *scalar_sparse.from_memory(desc, memory.read))
        else:
            q = scalar_ref.layer(desc, *scalar_ref.from_memory(desc, memory.read))
        for o in range(desc.ob * 8):
            for y in range(desc.final_h):
                for x in range(desc.final_w):
                    addr = desc.out_addr + (o // 8) * desc.out_plane_pitch + y * desc.out_row_pitch + x * 8 + o % 8
                    value = q[o][y][x] if o < desc.out_c else 0
                    assert expected[addr] == value & 0xFF
        checked += 1
    assert covered == set(expected)
    return checked


CHECKED = {}
FP16_MACS = 4000


def check_fp16(desc, memory, expected):
    """Recompute an FP16 layer in exact rationals from its memory image and compare every output byte."""
    lanes = 8
    k = 1 if desc.mode in (spec.MODE_1X1, spec.MODE_MATMUL) else 3
    ib = -(-desc.in_c // lanes)

    def half(addr):
        return int.from_bytes(memory.read(addr, 2), "little")

    x16 = np.zeros((ib * lanes, desc.in_h, desc.in_w), dtype=np.uint16)
    for c in range(desc.in_c):
        for y in range(desc.in_h):
            for x in range(desc.in_w):
                addr = desc.in_addr + (c // 8) * desc.in_plane_pitch + y * desc.in_row_pitch + x * 16 + (c % 8) * 2
                x16[c, y, x] = half(addr)
    if desc.mode == spec.MODE_DEPTHWISE:
        w16 = np.zeros((desc.out_c, 3, 3), dtype=np.uint16)
        for o in range(desc.out_c):
            for tap in range(9):
                w16[o, tap // 3, tap % 3] = half(desc.wgt_addr + (o // 8) * 160 + ((o % 8) * 9 + tap) * 2)
    else:
        pair = 128 if k == 1 else 1152
        w16 = np.zeros((desc.out_c, desc.in_c, k, k), dtype=np.uint16)
        for o in range(desc.out_c):
            for i in range(desc.in_c):
                for tap in range(k * k):
                    addr = desc.wgt_addr + ((o // 8) * ib + i // 8) * pair + (((o % 8) * 8 + i % 8) * k * k + tap) * 2
                    w16[o, i, tap // k, tap % k] = half(addr)
    bias = np.array([memory.read(desc.par_addr + 16 * o, 4) for o in range(desc.out_c)]).view("<f4").reshape(-1)
    scale = np.array([memory.read(desc.par_addr + 16 * o + 4, 4) for o in range(desc.out_c)]).view("<f4").reshape(-1)
    res16 = None
    if desc.res:
        res16 = np.zeros((desc.out_c, desc.out_h, desc.out_w), dtype=np.uint16)
        for o in range(desc.out_c):
            for y in range(desc.out_h):
                for x in range(desc.out_w):
                    addr = desc.res_addr + (o // 8) * desc.res_plane_pitch + y * desc.res_row_pitch
                    res16[o, y, x] = half(addr + x * 16 + (o % 8) * 2)
    if macs(desc) <= FP16_MACS:
        q = scalar_fp.layer(desc, x16, w16, bias.astype(np.float32), scale.astype(np.float32), res16)
    else:
        # Larger layers: the operands decoded here, the numerics of the model
        records = b"".join(b.tobytes() + s.tobytes() + bytes(8) for b, s in zip(bias, scale))
        records += bytes(16 * (-(-desc.out_c // 8) * 8 - desc.out_c))
        full_res = None
        if res16 is not None:
            full_res = np.zeros((-(-desc.out_c // 8) * 8,) + res16.shape[1:], dtype=np.uint16)
            full_res[: desc.out_c] = res16
        q = fp_layer.run_fp16(desc, x16, test_fp.weight_bytes(desc, w16), records, full_res)
    for o in range(-(-desc.out_c // 8) * 8):
        for y in range(desc.final_h):
            for x in range(desc.final_w):
                addr = desc.out_addr + (o // 8) * desc.out_plane_pitch + y * desc.out_row_pitch + x * 16 + (o % 8) * 2
                value = int(q[o][y][x]) if o < desc.out_c else 0
                assert expected[addr] | (expected[addr + 1] << 8) == value, (o, y, x)


def test_plain_loops_reach_most_cases():
    assert len(CHECKED) == len(SMALL)
    assert sum(1 for count in CHECKED.values() if count) >= 25


POSTPROCESSING = [(name, data) for name, data in all_cases() if name.startswith("pp_")]


@pytest.mark.parametrize("name,data", POSTPROCESSING, ids=[name for name, _ in POSTPROCESSING])
def test_postprocessing_cases_use_slope_and_residual(name, data):
    """The leaky and residual rings must have outputs below zero in every leaky layer and values that change."""
    generator = gen_case.Generator(name, data)
    generator.build()
    layers = [(desc, arrays) for _, desc, arrays in generator.case.layers if desc.check() == 0]
    leaky = [(desc, arrays) for desc, arrays in layers if desc.act == spec.ACT_LEAKY]
    assert all(arrays["below_zero"] > 0 for _, arrays in leaky)
    fp16 = [desc for desc, _ in layers if desc.fmt == spec.FMT_FP16]
    int8 = [desc for desc, _ in layers if desc.fmt == spec.FMT_INT8]
    if data.get("random_layers"):
        assert len(leaky) >= 2 and any(desc.res for desc, _ in layers)
        return

    # Directed rings: every layer leaky, every FP16 layer with residual, values that differ from the layer before
    assert len(leaky) == len(layers) >= 4
    assert all(desc.res for desc in fp16)
    for before, after in zip(fp16, fp16[1:]):
        assert (before.fp_leaky, before.fp_res_scale) != (after.fp_leaky, after.fp_res_scale)
    for before, after in zip(int8, int8[1:]):
        assert (before.leaky_mult, before.leaky_shift) != (after.leaky_mult, after.leaky_shift)
    assert not any(desc.fence for desc, _ in layers)


def first_beat(desc):
    """Output pixels (rows, columns) of a layer's first post-processing beat: one F(2x2) tile, the first row of a
    stride-2 F(2x2) tile or four pixels of a row."""
    if desc.winograd_s2:
        return slice(0, 1), slice(0, 3)
    if desc.mode == spec.MODE_F2:
        return slice(0, 2), slice(0, 2)
    return slice(0, 1), slice(0, 4)


# Random rings draw their values from lists, so two layers may share them
DIRECTED_POSTPROCESSING = [(name, data) for name, data in POSTPROCESSING if not data.get("random_layers")]


@pytest.mark.parametrize("name,data", DIRECTED_POSTPROCESSING, ids=[name for name, _ in DIRECTED_POSTPROCESSING])
def test_postprocessing_cases_catch_stale_values(name, data):
    """Each layer's first beat must change if the post-processing kept the slope and scale of the layer before."""
    generator = gen_case.Generator(name, data)
    generator.build()
    fields = {spec.FMT_FP16: ("fp_leaky", "fp_res_scale"),
              spec.FMT_INT8: ("leaky_mult", "leaky_shift", "res_mult", "res_shift")}
    before = {}
    for number, (_, desc, arrays) in enumerate(generator.case.layers):
        if desc.fmt in before:
            stale = copy.copy(desc)
            for field in fields[desc.fmt]:
                setattr(stale, field, getattr(before[desc.fmt], field))
            out = layer.run_layer(stale, arrays["x"], *arrays["operands"])
            rows, cols = first_beat(desc)
            region = (slice(0, desc.out_c), rows, cols)
            assert np.any(out[region] != arrays["out"][region]), f"layer {number}"
        before[desc.fmt] = desc
