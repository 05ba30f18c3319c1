"""Figures that the model gives the measurement runs: tile steps, least read traffic, kept input, batches, budget."""
import gen_case
import spec
from descriptor import Descriptor


def layer(**fields):
    desc = Descriptor(**fields)
    desc.blocks = fields.get("blocks", 1)
    desc.band_rows = fields.get("band_rows", 1)
    return desc


def test_tile_steps_of_the_review_layer():
    # The review's budget: 50,176 busy cycles in F(2x2) and 129,024 in direct mode
    f2 = layer(mode=spec.MODE_F2, pad=1, in_w=56, in_h=56, in_c=64, out_c=64)
    direct = layer(mode=spec.MODE_DIRECT, pad=1, in_w=56, in_h=56, in_c=64, out_c=64)
    assert f2.tile_steps() == 50176
    assert direct.tile_steps() == 129024


def test_read_minimum_counts_shared_beats_once():
    desc = layer(mode=spec.MODE_1X1, in_w=3, in_h=2, in_c=8, out_c=8)
    desc.wgt_addr = 0x1000
    desc.par_addr = 0x2010
    desc.in_addr = 0x3004
    desc.in_row_pitch = 24
    desc.in_plane_pitch = 48
    size, beats = desc.read_minimum()
    assert size == 64 + 128 + 2 * 24
    # Weights 2 beats, parameters 0x2010..0x208f 5 beats, input rows 0x3004..0x3033 2 beats
    assert beats == 2 + 5 + 2


def test_keep_sizes_the_input_regions_for_every_plane():
    desc = layer(mode=spec.MODE_F2, stream=1, pad=1, in_w=14, in_h=14, in_c=40, out_c=16, blocks=2, band_rows=7)
    desc.in_rp, desc.in_pp = 8, 16 * 8
    desc.out_rp, desc.out_pp = 8, 14 * 8
    desc.in_base0, desc.in_base1 = 0, 2 * 16 * 8
    desc.out_base0, desc.out_base1 = 20000, 30000
    assert desc.check() == 0
    assert not desc.keeps_input()
    assert desc.regions()["IN0"][3] == 2

    # IB planes of IN0 run into IN1, past the top, or over a plane pitch too small
    desc.keep = 1
    assert desc.keeps_input()
    assert desc.regions()["IN0"][3] == 5
    assert desc.check() == spec.CHECK_OVERLAP
    desc.in_base1 = 65536 - 4 * 16 * 8
    assert desc.check() == spec.CHECK_REGION_FIT
    desc.in_base1 = 10000
    assert desc.check() == 0
    desc.blocks, desc.in_pp = 1, 0
    assert desc.check() == spec.CHECK_PITCH
    desc.keep = 0
    assert desc.check() == 0


def test_keep_is_ignored_outside_the_streaming_order():
    resident = layer(mode=spec.MODE_DIRECT, pad=1, in_w=8, in_h=4, in_c=24, out_c=8, keep=1)
    depthwise = layer(mode=spec.MODE_DEPTHWISE, stream=1, pad=1, in_w=8, in_h=4, in_c=24, out_c=24, keep=1)
    for desc in (resident, depthwise):
        plain = layer(**{**vars(desc), "keep": 0})
        assert not desc.keeps_input()
        assert desc.regions() == plain.regions()
        assert desc.read_minimum() == plain.read_minimum()
    assert depthwise.regions()["IN0"][3] == 1


def test_read_minimum_counts_the_input_per_output_block_without_keep():
    desc = layer(mode=spec.MODE_1X1, stream=1, in_w=4, in_h=2, in_c=16, out_c=24, blocks=1)
    desc.wgt_addr, desc.par_addr, desc.in_addr = 0x1000, 0x2000, 0x3000
    desc.in_row_pitch, desc.in_plane_pitch = 32, 64
    size, beats = desc.read_minimum()
    # Input 2 planes of 2 rows of one beat, weights 6 pair blocks of 2 beats, parameters 24 records
    assert (size, beats) == (6 * 64 + 24 * 16 + 3 * 4 * 32, 12 + 12 + 3 * 4)
    desc.keep = 1
    assert desc.read_minimum() == (6 * 64 + 24 * 16 + 4 * 32, 12 + 12 + 4)


def test_batches_follow_the_batch_rule():
    # 28 tile columns: two rows a batch; F(4x4) segments of 16 tiles; pooled direct pairs of rows
    f2 = layer(mode=spec.MODE_F2, pad=1, in_w=56, in_h=56, in_c=8, out_c=8, band_rows=7)
    assert [tiles for *_, tiles in gen_case.batches(f2)] == [56, 56, 56, 28] * 4
    f4 = layer(mode=spec.MODE_F4, fmt=1, pad=1, in_w=80, in_h=4, in_c=8, out_c=8, band_rows=1)
    assert [tiles for *_, tiles in gen_case.batches(f4)] == [16, 4]
    pooled = layer(mode=spec.MODE_DIRECT, pad=1, pool=spec.POOL_MAX, in_w=640, in_h=4, in_c=8, out_c=8, band_rows=4)
    assert [tiles for *_, tiles in gen_case.batches(pooled)] == [64, 16, 64, 16]


def test_budget_covers_the_measured_layers():
    # Cycles of the 56x56x64-to-64 runs of make perf at 150-cycle reads and 20% backpressure
    for mode, measured in ((spec.MODE_DIRECT, 136222), (spec.MODE_F2, 57296)):
        desc = layer(mode=mode, pad=1, in_w=56, in_h=56, in_c=64, out_c=64, blocks=8,
                     band_rows=14 if mode == spec.MODE_DIRECT else 7)
        desc.in_row_pitch, desc.in_plane_pitch = 56 * 8, 56 * 56 * 8
        desc.out_row_pitch, desc.out_plane_pitch = 56 * 8, 56 * 56 * 8
        cycles = gen_case.layer_cycles(desc, 150, 20, 1.25)
        assert measured < 2 * cycles < 8 * measured


def test_weight_sets_follow_the_batches():
    # 56x56 F(4x4): 14 tile rows of 14 tiles, one whole row a batch of at most 16 tiles, 8x8 pairs, 3 rounds
    f4 = layer(fmt=spec.FMT_FP16, mode=spec.MODE_F4, pad=1, in_w=56, in_h=56, in_c=64, out_c=64, band_rows=2)
    assert gen_case.weight_sets(f4) == 14 * 64 * 3
    # 64 wide F(4x4): rows of 16 tiles, so two bands of two rows give four batches of 2x4 pairs
    wide = layer(fmt=spec.FMT_FP16, mode=spec.MODE_F4, pad=1, in_w=64, in_h=16, in_c=32, out_c=16, band_rows=2)
    assert gen_case.weight_sets(wide) == 4 * 8 * 3
    # Rows of 20 tiles are cut into segments of 16 and 4
    long_rows = layer(fmt=spec.FMT_FP16, mode=spec.MODE_F4, pad=1, in_w=80, in_h=4, in_c=8, out_c=8)
    assert gen_case.weight_sets(long_rows) == 2 * 3
    # Direct 3x3 with 7 tiles a row: 9 rows fit a batch, 9 passes per pair
    direct = layer(mode=spec.MODE_DIRECT, pad=1, in_w=112, in_h=20, in_c=16, out_c=8, band_rows=20)
    assert gen_case.weight_sets(direct) == 3 * 2 * 9
    # Depthwise passes go over the output blocks alone
    depthwise = layer(mode=spec.MODE_DEPTHWISE, pad=1, in_w=16, in_h=4, in_c=24, out_c=24, band_rows=4)
    assert gen_case.weight_sets(depthwise) == 1 * 3 * 9


def test_kept_read_bound_separates_the_two_paths():
    # The bound of stream_keep_read_once lies above its least reads and below the least reads of KEEP clear
    desc = layer(mode=spec.MODE_DIRECT, stream=1, keep=1, pad=1, res=1, in_w=40, in_h=8, in_c=40, out_c=32,
                 blocks=2, band_rows=4)
    desc.wgt_addr, desc.par_addr, desc.in_addr, desc.res_addr = 0x10000, 0x20000, 0x30000, 0x40000
    desc.in_row_pitch, desc.in_plane_pitch = 40 * 8, 40 * 8 * 8
    desc.res_row_pitch, desc.res_plane_pitch = 40 * 8, 40 * 8 * 8
    assert desc.chunk_blocks() == [2, 2, 1]
    most = gen_case.kept_read_most(desc)
    kept = desc.read_minimum()[1]
    desc.keep = 0
    assert kept < most < desc.read_minimum()[1]


def test_stride2_winograd_figures():
    # 112x112x64-to-64 with PAD: 19x19 tiles of 3x3, four phase passes per pair, 92,416 busy cycles
    s2 = layer(mode=spec.MODE_F2, stride2=1, pad=1, in_w=112, in_h=112, in_c=64, out_c=64, band_rows=2)
    assert (s2.tc, s2.tr, s2.tile_steps()) == (19, 19, 92416)
    direct = layer(mode=spec.MODE_DIRECT, stride2=1, pad=1, in_w=112, in_h=112, in_c=64, out_c=64)
    assert direct.tile_steps() == 129024

    # 19 tiles a row: three rows a batch of 57 tiles, the band's last row alone
    assert [tiles for *_, tiles in gen_case.batches(s2)][:3] == [38, 38, 38]
    six = layer(mode=spec.MODE_F2, stride2=1, pad=1, in_w=112, in_h=112, in_c=64, out_c=64, band_rows=6)
    assert [tiles for *_, tiles in gen_case.batches(six)][:2] == [57, 57]
    # Bands of 6, 6, 6 and 1 tile rows give 7 batches
    assert gen_case.weight_sets(six) == 7 * 64 * 4

    # PAD clear and even IN_W and IN_H: the last column and row are not read
    cut = layer(mode=spec.MODE_F2, stride2=1, in_w=10, in_h=8, in_c=8, out_c=8)
    cut.in_addr, cut.in_row_pitch, cut.in_plane_pitch = 0x10000, 1024, 65536
    cut.wgt_addr, cut.par_addr = 0x40000, 0x50000
    size, _ = cut.read_minimum()
    assert (cut.effective_w, cut.effective_h) == (9, 7)
    assert size == 576 + 128 + 7 * 9 * 8
