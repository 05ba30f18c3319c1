"""Column strips: descriptor field, check 14, region shapes and outputs that do not depend on the strip width."""
import copy
import json
import os
from fractions import Fraction

import numpy as np
import pytest

import fp_layer
import gen_case
import layer
import spec
import test_fp
import winograd
from descriptor import Descriptor


def test_strip_field_round_trip():
    desc = Descriptor(strip_tiles=0xBEEE, relu6_max=-5)
    again = Descriptor.unpack(desc.pack())
    assert again.strip_tiles == 0xBEEE and again.relu6_max == -5


def wide_f4(**fields):
    values = dict(mode=spec.MODE_F4, fmt=1, in_w=960, in_h=8, in_c=64, out_c=64, pad=1, band_rows=1, blocks=8)
    values.update(fields)
    return Descriptor(**values)


def test_strip_width():
    assert wide_f4().strip_width == 240
    assert wide_f4(strip_tiles=16).strip_width == 16
    assert wide_f4(strip_tiles=16).strips == 15
    assert wide_f4(strip_tiles=22).strips == 11
    assert wide_f4(strip_tiles=22).strip_tile_columns(10) == (220, 240)
    assert wide_f4(strip_tiles=400).strip_width == 240


def test_regions_are_sized_for_one_strip():
    desc = wide_f4(strip_tiles=16, res=1)
    regions = desc.regions()
    assert regions["IN0"][5] == (16 * 4 - 1) + 3
    assert regions["OUT0"][5] == 16 * 4
    assert regions["RES0"][5] == 16 * 4
    pooled = Descriptor(mode=spec.MODE_F2, fmt=1, in_w=100, in_h=8, in_c=8, out_c=8, pad=1, pool=1, strip_tiles=6)
    assert pooled.regions()["OUT0"][5] == 6


def place(desc):
    """Regions one after another, row pitch equal to the words per row."""
    cursor = 0
    shapes = {}
    for name, region in desc.regions().items():
        _, _, _, planes, rows, words = region
        shapes[name] = (cursor, words, rows * words)
        cursor += planes * rows * words
    desc.in_base0, desc.in_rp, desc.in_pp = shapes["IN0"]
    desc.in_base1 = shapes["IN1"][0]
    desc.out_base0, desc.out_rp, desc.out_pp = shapes["OUT0"]
    desc.out_base1 = shapes["OUT1"][0]
    if desc.res:
        desc.res_base0, desc.res_rp, desc.res_pp = shapes["RES0"]
        desc.res_base1 = shapes["RES1"][0]
    return desc


def test_wide_layer_needs_strips():
    assert place(wide_f4()).check() == spec.CHECK_REGION_FIT
    assert place(wide_f4(strip_tiles=16)).check() == 0


STRIP_CHECKS = [(0, 0), (2, 0), (10, 0), (12, 0), (1, spec.CHECK_STRIP), (3, spec.CHECK_STRIP), (11, spec.CHECK_STRIP)]


@pytest.mark.parametrize("strip_tiles,check", STRIP_CHECKS)
def test_check_14(strip_tiles, check):
    desc = place(wide_f4(in_w=40, strip_tiles=strip_tiles))
    assert desc.tc == 10
    assert desc.check() == check


def test_earlier_checks_win_over_14():
    desc = place(wide_f4(strip_tiles=16))
    desc.strip_tiles = 15
    desc.blocks = 0
    assert desc.check() == spec.CHECK_BLOCKS


@pytest.mark.parametrize("mode", [spec.MODE_DIRECT, spec.MODE_F2, spec.MODE_F4])
def test_output_does_not_depend_on_strips(mode):
    rng = np.random.default_rng(mode + 40)
    outputs = []
    for strip_tiles in (0, 2, 4):
        desc = Descriptor(mode=mode, fmt=1, in_w=21, in_h=6, in_c=8, out_c=8, pad=1, res=1, strip_tiles=strip_tiles)
        desc.fp_res_scale = 0x3F000000
        x16 = test_fp.random16(np.random.default_rng(1), (8, 6, 21), scale=2.0)
        w16 = test_fp.random16(np.random.default_rng(2), (8, 8, 3, 3), scale=0.5)
        res16 = test_fp.random16(np.random.default_rng(3), (8, desc.out_h, desc.out_w))
        params = test_fp.param_bytes(rng.uniform(-1, 1, 8) * 0 + 0.25, np.ones(8))
        outputs.append(layer.run_layer(desc, x16, test_fp.weight_bytes(desc, w16), params, res16))
    assert all(np.array_equal(outputs[0], other) for other in outputs[1:])


def test_fp16_matrices_match_the_derived_ones():
    assert np.array_equal(fp_layer.BT_F4, winograd.BT_F4.astype(np.int64))
    assert np.array_equal(fp_layer.AT_F4, winograd.AT_F4.astype(np.int64))
    assert np.array_equal(fp_layer.BT_F2, winograd.BT_F2)
    assert np.array_equal(fp_layer.AT_F2, winograd.AT_F2)
    assert np.array_equal(fp_layer.G2_F2, winograd.G2_F2)
    for row, fractions in zip(fp_layer.G_F4_UNITS, winograd.G_F4_FRACTIONS):
        for units, fraction in zip(row, fractions):
            value = Fraction(int(units), 1 << fp_layer.G_F4_SHIFT)
            assert value == Fraction(float(np.float32(float(fraction))))


@pytest.mark.parametrize("name", ["strip_f2_partial", "strip_int8", "strip_f4_residual", "strip_direct_pool"])
def test_case_bytes_do_not_depend_on_strips(name):
    path = os.path.join(os.path.dirname(os.path.dirname(os.path.abspath(__file__))), "tests", "cases", name + ".json")
    data = json.load(open(path))
    whole = copy.deepcopy(data)
    for item in whole["layers"]:
        item["strip_tiles"] = 0
    results = []
    for variant in (data, whole):
        generator = gen_case.Generator(name, variant)
        generator.build()
        assert any(desc.strip_tiles for desc in generator.descs) == (variant is data)
        results.append(generator.driver.block.expected_writes())
    assert results[0] == results[1] and results[0]
