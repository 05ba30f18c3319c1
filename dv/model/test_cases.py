"""Case generation: determinism, registration and an independent recheck of the expected bytes."""
import filecmp
import glob
import os
import re

import pytest

import gen_case
import memimage
import scalar_ref
import spec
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


@pytest.mark.parametrize("name,data", list(all_cases()), ids=[name for name, _ in all_cases()])
def test_generation_is_deterministic(tmp_path, name, data):
    first = generate(tmp_path / "a", name, data)
    second = generate(tmp_path / "b", name, data)
    for file in ("mem.hex", "script.txt", "expect.hex"):
        assert filecmp.cmp(os.path.join(first, file), os.path.join(second, file), shallow=False)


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
    folder = generate(tmp_path, name, data)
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
        rows = list(
            memimage.tensor_rows(
                desc.out_addr, desc.out_row_pitch, desc.out_plane_pitch, desc.ob, desc.final_h, desc.final_w, 8
            )
        )
        if desc.dst_spad:
            continue
        for addr, length in rows:
            covered.update(range(addr, addr + length))
        if desc.src_spad or macs(desc) > 60000:
            continue
        q = scalar_ref.layer(desc, *scalar_ref.from_memory(desc, memory.read))
        for o in range(desc.ob * 8):
            for y in range(desc.final_h):
                for x in range(desc.final_w):
                    addr = desc.out_addr + (o // 8) * desc.out_plane_pitch + y * desc.out_row_pitch + x * 8 + o % 8
                    value = q[o][y][x] if o < desc.out_c else 0
                    assert expected[addr] == value & 0xFF
        checked += 1
    assert covered == set(expected)
    CHECKED[name] = checked


CHECKED = {}


def test_plain_loops_reach_most_cases():
    assert len(CHECKED) == len(SMALL)
    assert sum(1 for count in CHECKED.values() if count) >= 25
