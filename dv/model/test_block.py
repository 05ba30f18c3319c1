"""Descriptor encoding, descriptor checks and the block's control behaviour."""
import dataclasses

import numpy as np
import pytest

import memimage
import spec
from block import Block, ModelError
from descriptor import FIELDS, Descriptor


def test_descriptor_round_trip():
    rng = np.random.default_rng(1)
    for _ in range(200):
        values = {}
        for name, _, _, width, is_signed in FIELDS:
            low = -(1 << (width - 1)) if is_signed else 0
            high = (1 << (width - 1)) if is_signed else (1 << width)
            values[name] = int(rng.integers(low, high))
        for name in ("in_addr", "out_addr", "res_addr", "wgt_addr", "par_addr"):
            values[name] = int(rng.integers(0, 1 << 40))
        desc = Descriptor(**values)
        data = desc.pack()
        assert len(data) == 128
        assert Descriptor.unpack(data) == desc


def valid_descriptor():
    desc = Descriptor(mode=spec.MODE_DIRECT, pad=1, in_w=20, in_h=6, in_c=8, out_c=16, band_rows=2, blocks=2)
    desc.in_base0, desc.in_base1, desc.in_rp, desc.in_pp = 0, 1000, 20, 100
    desc.out_base0, desc.out_base1, desc.out_rp, desc.out_pp = 2000, 3000, 20, 40
    desc.res_base0, desc.res_base1, desc.res_rp, desc.res_pp = 4000, 5000, 20, 40
    assert desc.check() == 0
    return desc


MUTATIONS = [
    (spec.CHECK_MODE, dict(mode=6)),
    (spec.CHECK_MODE, dict(mode=15, in_rp=1)),
    (spec.CHECK_FMT_MODE, dict(mode=spec.MODE_F4)),
    (spec.CHECK_STRIDE_MODE, dict(mode=spec.MODE_F4, fmt=spec.FMT_FP16, stride2=1)),
    (spec.CHECK_STRIDE_MODE, dict(mode=spec.MODE_MATMUL, stride2=1, in_h=1)),
    (spec.CHECK_PAD_MODE, dict(mode=spec.MODE_1X1)),
    (spec.CHECK_POOL, dict(pool=3)),
    (spec.CHECK_POOL, dict(pool=1, in_h=1)),
    (spec.CHECK_POOL, dict(mode=spec.MODE_F2, stride2=1, pool=1)),
    (spec.CHECK_POOL, dict(mode=spec.MODE_F2, stride2=1, pool=2, band_rows=3)),
    (spec.CHECK_SIZE, dict(in_w=0)),
    (spec.CHECK_SIZE, dict(in_h=4097)),
    (spec.CHECK_SIZE, dict(mode=spec.MODE_MATMUL, pad=0, in_h=2)),
    (spec.CHECK_SIZE, dict(pad=0, in_w=2)),
    (spec.CHECK_CHANNELS, dict(out_c=0)),
    (spec.CHECK_CHANNELS, dict(in_c=8193)),
    (spec.CHECK_CHANNELS, dict(mode=spec.MODE_DEPTHWISE, in_c=8, out_c=16)),
    (spec.CHECK_BAND, dict(band_rows=0)),
    (spec.CHECK_BAND, dict(pool=2, band_rows=3)),
    (spec.CHECK_BLOCKS, dict(blocks=0)),
    (spec.CHECK_BLOCKS, dict(blocks=33)),
    (spec.CHECK_REGION_FIT, dict(out_base1=65530)),
    (spec.CHECK_OVERLAP, dict(in_base1=50)),
    (spec.CHECK_OVERLAP, dict(src_spad=1, in_addr=2000 * 16)),
    (spec.CHECK_GROUP_FIT, dict(in_c=1024, in_pp=1, blocks=2)),
    (spec.CHECK_PITCH, dict(in_rp=10)),
    (spec.CHECK_PITCH, dict(out_pp=30)),
]


@pytest.mark.parametrize("check,changes", MUTATIONS)
def test_each_check(check, changes):
    desc = dataclasses.replace(valid_descriptor(), **changes)
    assert desc.check() == check


# Resident tensors of 60 words (SRC) and 120 words (DST) that end at word 65,535, or one word later
SPAD_END = spec.SPAD_WORDS * spec.SPAD_WORD_BYTES
SRC_TENSOR = dict(src_spad=1, in_row_pitch=160, in_plane_pitch=960)
DST_TENSOR = dict(dst_spad=1, out_row_pitch=160, out_plane_pitch=960)
TENSOR_ENDS = [
    (0, dict(SRC_TENSOR, in_addr=SPAD_END - 960)),
    (spec.CHECK_REGION_FIT, dict(SRC_TENSOR, in_addr=SPAD_END - 960 + 16)),
    (spec.CHECK_REGION_FIT, dict(SRC_TENSOR, in_addr=SPAD_END - 16)),
    (0, dict(DST_TENSOR, out_addr=SPAD_END - 1920)),
    (spec.CHECK_REGION_FIT, dict(DST_TENSOR, out_addr=SPAD_END - 1920 + 16)),
    (spec.CHECK_REGION_FIT, dict(DST_TENSOR, out_addr=SPAD_END - 16)),
]


@pytest.mark.parametrize("check,changes", TENSOR_ENDS)
def test_resident_tensor_fits_the_scratchpad(check, changes):
    desc = dataclasses.replace(valid_descriptor(), **changes)
    last = max(last for _, last in desc.spad_tensors().values())
    assert last == spec.SPAD_WORDS - 1 if check == 0 else last >= spec.SPAD_WORDS
    assert desc.check() == check


def test_region_fit_comes_before_overlap_for_a_tensor():
    desc = dataclasses.replace(valid_descriptor(), **dict(DST_TENSOR, out_addr=SPAD_END - 1920 + 16))
    desc.out_base1 = spec.SPAD_WORDS - 150
    assert desc.check() == spec.CHECK_REGION_FIT
    desc.out_addr -= 16
    assert desc.check() == spec.CHECK_OVERLAP


def test_pool_band_rule_only_in_row_tile_modes():
    desc = dataclasses.replace(valid_descriptor(), mode=spec.MODE_F2, pool=1, band_rows=3, in_pp=200, out_pp=100)
    desc.in_base1 = 1000
    assert desc.check() == 0


def test_stream_allows_many_blocks():
    desc = dataclasses.replace(valid_descriptor(), stream=1, blocks=250, in_c=8 * 300, in_pp=100)
    desc.in_base1, desc.out_base0, desc.out_base1 = 30000, 60000, 62000
    assert desc.check() == spec.CHECK_GROUP_FIT
    desc.blocks = 227
    assert desc.check() == 0
    desc.blocks = 0
    assert desc.check() == spec.CHECK_BLOCKS


# Block control


def make_block(layers=1):
    memory = memimage.Memory()
    rng = np.random.default_rng(2)
    descs = []
    for number in range(layers):
        desc = valid_descriptor()
        desc.out_c = 8
        desc.blocks = 1
        desc.in_addr, desc.in_row_pitch, desc.in_plane_pitch = 0x10000 * (number + 1) + 3, 170, 2000
        desc.out_addr, desc.out_row_pitch, desc.out_plane_pitch = 0x800000 + 0x10000 * number + 5, 161, 1000
        desc.wgt_addr, desc.par_addr = 0x900000 + 0x1000 * number, 0xA00000 + 0x100 * number
        memory.write(desc.in_addr, rng.integers(0, 256, size=2000, dtype=np.uint8).tobytes())
        memory.write(desc.wgt_addr, rng.integers(0, 256, size=576, dtype=np.uint8).tobytes())
        record = np.array([5, 1 << 30], dtype="<i4").tobytes() + bytes([20]) + bytes(7)
        memory.write(desc.par_addr, record * 8)
        desc.irq = int(number == layers - 1)
        memory.write(0x4000 + 128 * number, desc.pack())
        descs.append(desc)
    block = Block(memory)
    block.apb_write(spec.RING_BASE_LO, 0x4000)
    block.apb_write(spec.RING_SIZE, 3)
    block.apb_write(spec.IRQ_ENABLE, 7)
    block.apb_write(spec.CTRL, spec.CTRL_ENABLE)
    return block, descs


def test_register_reset_values_and_unmapped():
    block = Block(memimage.Memory())
    assert block.apb_read(spec.ID)[:2] == (spec.ID_VALUE, 0xFFFFFFFF)
    for addr in (spec.CTRL, spec.STATUS, spec.CONS_IDX, spec.IRQ_STATUS, spec.ERR_CODE, spec.CYCLE_LO):
        assert block.apb_read(addr)[0] == 0
    assert block.apb_read(0x034)[2]
    assert block.apb_write(0x070, 1)
    block.apb_write(spec.RING_SIZE, 14)
    assert block.apb_read(spec.RING_SIZE)[0] == 12


def test_run_completes_in_order_with_done():
    block, _ = make_block(2)
    block.apb_write(spec.PROD_IDX, 2)
    block.sync(through_irq=True)
    assert block.apb_read(spec.CONS_IDX)[0] == 2
    assert block.apb_read(spec.IRQ_STATUS)[0] == spec.IRQ_DONE
    assert block.irq_done()
    assert len(block.expected_writes()) == 2 * 20 * 6 * 8


def test_younger_fetch_error_is_replaced_by_older_store_error():
    block, descs = make_block(2)
    block.inject_range(False, True, 0x4080, 0x4100)
    block.inject_range(True, False, descs[0].out_addr, descs[0].out_addr + 100000)
    block.apb_write(spec.PROD_IDX, 2)
    block.sync()
    assert block.apb_read(spec.ERR_CODE)[0] == spec.ERR_WR_SLVERR
    assert block.apb_read(spec.ERR_INDEX)[0] == 0
    assert block.apb_read(spec.CONS_IDX)[0] == 0
    assert block.irq_error() and not block.irq_done()
    assert block.expected_writes() == {}


def test_fetch_error_after_older_layer_completes():
    block, _ = make_block(2)
    block.inject_range(False, False, 0x4080, 0x4081)
    block.apb_write(spec.PROD_IDX, 2)
    block.sync()
    assert block.apb_read(spec.ERR_CODE)[0] == spec.ERR_FETCH_SLVERR
    assert block.apb_read(spec.ERR_INDEX)[0] == 1
    assert block.apb_read(spec.ERR_ADDR_LO)[0] == 0x4080
    assert block.apb_read(spec.CONS_IDX)[0] == 1
    block.clear_injections()
    block.apb_write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ERR_CLEAR)
    block.sync()
    assert block.apb_read(spec.CONS_IDX)[0] == 2
    assert len(block.expected_writes()) == 2 * 20 * 6 * 8


def test_ambiguous_read_injection_is_refused():
    block, descs = make_block(1)
    block.inject_range(False, False, descs[0].in_addr + 1000, descs[0].in_addr + 1001)
    with pytest.raises(ModelError):
        block.apb_write(spec.PROD_IDX, 1)


def test_abort_makes_running_layers_uncertain():
    block, _ = make_block(2)
    block.apb_write(spec.PROD_IDX, 2)
    block.apb_write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
    value, known, _ = block.apb_read(spec.IRQ_STATUS)
    assert value & known == spec.IRQ_ABORT_DONE and not known & spec.IRQ_DONE
    assert block.apb_read(spec.CONS_IDX)[0] == 2
    with pytest.raises(ModelError):
        block.expected_writes()
    block.mark_writes()
    assert block.expected_writes() == {}


def test_event_wait_and_set():
    block, descs = make_block(1)
    descs[0].event_wait, descs[0].event_set = 0x3, 0x80
    block.mem.write(0x4000, descs[0].pack())
    block.apb_write(spec.EVENT_SET, 0x1)
    block.apb_write(spec.PROD_IDX, 1)
    assert block.waiting and block.apb_read(spec.STATUS)[0] == spec.STATUS_BUSY | spec.STATUS_EVENT_WAIT
    block.apb_write(spec.EVENT_SET, 0x2)
    block.sync()
    assert block.apb_read(spec.EVENT)[0] == 0x80
    assert block.apb_read(spec.CONS_IDX)[0] == 1


def test_invalid_descriptor_waits_for_its_events():
    block, descs = make_block(1)
    descs[0].event_wait, descs[0].event_set, descs[0].band_rows = 0x3, 0x80, 0
    block.mem.write(0x4000, descs[0].pack())
    block.apb_write(spec.EVENT_SET, 0x5)
    block.apb_write(spec.PROD_IDX, 1)
    assert block.waiting and block.apb_read(spec.STATUS)[0] == spec.STATUS_BUSY | spec.STATUS_EVENT_WAIT
    assert block.apb_read(spec.ERR_CODE)[0] == 0
    assert not block.irq_error()

    # Report the error once the last flag is set, with the flags consumed and none set
    block.apb_write(spec.EVENT_SET, 0x2)
    assert block.halted and not block.waiting
    assert block.apb_read(spec.ERR_CODE)[0] == spec.ERR_INVALID | spec.CHECK_BAND << 8
    assert block.apb_read(spec.ERR_INDEX)[0] == 0
    assert block.apb_read(spec.CONS_IDX)[0] == 0
    assert block.apb_read(spec.EVENT)[0] == 0x4
    assert block.irq_error()

    # Wait again after ERR_CLEAR, because the first start consumed the flags
    block.apb_write(spec.IRQ_STATUS, spec.IRQ_ERROR)
    block.apb_write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ERR_CLEAR)
    assert block.waiting and not block.halted and not block.irq_error()
    block.apb_write(spec.EVENT_SET, 0x3)
    assert block.halted and block.apb_read(spec.EVENT)[0] == 0x4
    block.apb_write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
    assert block.apb_read(spec.CONS_IDX)[0] == 1 and not block.halted


def test_resident_tensor_past_the_end_halts_the_block():
    block, descs = make_block(1)
    descs[0].dst_spad, descs[0].out_row_pitch, descs[0].out_plane_pitch = 1, 160, 960
    descs[0].out_addr = SPAD_END - 960 + 16
    block.mem.write(0x4000, descs[0].pack())
    block.apb_write(spec.PROD_IDX, 1)
    assert block.apb_read(spec.ERR_CODE)[0] == spec.ERR_INVALID | spec.CHECK_REGION_FIT << 8
    assert block.apb_read(spec.ERR_ADDR_LO)[0] == 0x4000
    assert block.irq_error() and block.halted
