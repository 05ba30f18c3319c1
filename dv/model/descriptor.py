"""Descriptor layout, derived sizes, scratchpad regions and checks."""
import dataclasses
import struct

import spec


def ceil_div(a, b):
    return -(-a // b)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# Fields as (name, word, low bit, width, signed)
FIELDS = (
    ("mode", 0, 0, 4, False),
    ("fmt", 0, 4, 1, False),
    ("stride2", 0, 5, 1, False),
    ("pad", 0, 6, 1, False),
    ("keep", 0, 7, 1, False),
    ("act", 0, 8, 2, False),
    ("pool", 0, 10, 2, False),
    ("res", 0, 12, 1, False),
    ("stream", 0, 13, 1, False),
    ("src_spad", 0, 14, 1, False),
    ("dst_spad", 0, 15, 1, False),
    ("irq", 0, 16, 1, False),
    ("fence", 0, 17, 1, False),
    ("sparse", 0, 18, 1, False),
    ("in_w", 1, 0, 16, False),
    ("in_h", 1, 16, 16, False),
    ("in_c", 2, 0, 16, False),
    ("out_c", 2, 16, 16, False),
    ("band_rows", 3, 0, 8, False),
    ("blocks", 3, 8, 8, False),
    ("event_wait", 3, 16, 8, False),
    ("event_set", 3, 24, 8, False),
    ("in_row_pitch", 6, 0, 32, False),
    ("in_plane_pitch", 7, 0, 32, False),
    ("out_row_pitch", 10, 0, 32, False),
    ("out_plane_pitch", 11, 0, 32, False),
    ("res_row_pitch", 14, 0, 32, False),
    ("res_plane_pitch", 15, 0, 32, False),
    ("zp_in", 20, 0, 8, True),
    ("zp_out", 20, 8, 8, True),
    ("zp_res", 20, 16, 8, True),
    ("res_mult", 21, 0, 32, True),
    ("res_shift", 22, 0, 6, False),
    ("leaky_shift", 22, 8, 6, False),
    ("leaky_mult", 22, 16, 16, True),
    ("relu6_max", 23, 0, 16, True),
    ("strip_tiles", 23, 16, 16, False),
    ("fp_leaky", 24, 0, 32, False),
    ("fp_res_scale", 25, 0, 32, False),
    ("in_base0", 26, 0, 16, False),
    ("in_base1", 26, 16, 16, False),
    ("in_rp", 27, 0, 16, False),
    ("in_pp", 27, 16, 16, False),
    ("res_base0", 28, 0, 16, False),
    ("res_base1", 28, 16, 16, False),
    ("res_rp", 29, 0, 16, False),
    ("res_pp", 29, 16, 16, False),
    ("out_base0", 30, 0, 16, False),
    ("out_base1", 30, 16, 16, False),
    ("out_rp", 31, 0, 16, False),
    ("out_pp", 31, 16, 16, False),
)

# 40-bit addresses as (name, low word, high word)
ADDRESSES = (
    ("in_addr", 4, 5),
    ("out_addr", 8, 9),
    ("res_addr", 12, 13),
    ("wgt_addr", 16, 17),
    ("par_addr", 18, 19),
)


@dataclasses.dataclass
class Descriptor:
    mode: int = 0
    fmt: int = 0
    stride2: int = 0
    pad: int = 0
    keep: int = 0
    act: int = 0
    pool: int = 0
    res: int = 0
    stream: int = 0
    src_spad: int = 0
    dst_spad: int = 0
    irq: int = 0
    fence: int = 0
    sparse: int = 0
    in_w: int = 1
    in_h: int = 1
    in_c: int = 1
    out_c: int = 1
    band_rows: int = 1
    blocks: int = 1
    event_wait: int = 0
    event_set: int = 0
    in_addr: int = 0
    in_row_pitch: int = 0
    in_plane_pitch: int = 0
    out_addr: int = 0
    out_row_pitch: int = 0
    out_plane_pitch: int = 0
    res_addr: int = 0
    res_row_pitch: int = 0
    res_plane_pitch: int = 0
    wgt_addr: int = 0
    par_addr: int = 0
    zp_in: int = 0
    zp_out: int = 0
    zp_res: int = 0
    res_mult: int = 0
    res_shift: int = 0
    leaky_shift: int = 0
    leaky_mult: int = 0
    relu6_max: int = 0
    strip_tiles: int = 0
    fp_leaky: int = 0
    fp_res_scale: int = 0
    in_base0: int = 0
    in_base1: int = 0
    in_rp: int = 0
    in_pp: int = 0
    res_base0: int = 0
    res_base1: int = 0
    res_rp: int = 0
    res_pp: int = 0
    out_base0: int = 0
    out_base1: int = 0
    out_rp: int = 0
    out_pp: int = 0

    # Encode as 128 bytes
    def pack(self):
        words = [0] * 32
        for name, word, low, width, _ in FIELDS:
            value = getattr(self, name) & ((1 << width) - 1)
            words[word] |= value << low
        for name, low_word, high_word in ADDRESSES:
            value = getattr(self, name)
            words[low_word] = value & 0xFFFFFFFF
            words[high_word] = (value >> 32) & 0xFF
        return struct.pack("<32I", *words)

    @classmethod
    def unpack(cls, data):
        words = struct.unpack("<32I", bytes(data))
        fields = {}
        for name, word, low, width, is_signed in FIELDS:
            value = (words[word] >> low) & ((1 << width) - 1)
            fields[name] = signed(value, width) if is_signed else value
        for name, low_word, high_word in ADDRESSES:
            fields[name] = words[low_word] | ((words[high_word] & 0xFF) << 32)
        return cls(**fields)

    # Derived sizes
    @property
    def kernel(self):
        return 1 if self.mode in (spec.MODE_1X1, spec.MODE_MATMUL) else 3

    @property
    def stride(self):
        return 2 if self.stride2 else 1

    @property
    def padding(self):
        return 1 if self.pad else 0

    @property
    def out_w(self):
        return (self.in_w + 2 * self.padding - self.kernel) // self.stride + 1

    @property
    def out_h(self):
        return (self.in_h + 2 * self.padding - self.kernel) // self.stride + 1

    @property
    def ib(self):
        return ceil_div(self.in_c, spec.LANES)

    @property
    def ob(self):
        return ceil_div(self.out_c, spec.LANES)

    @property
    def input_pairs(self):
        """NP, the pairs of input blocks that the sets of a SPARSE layer cover."""
        return ceil_div(self.ib, 2)

    @property
    def weight_units(self):
        """Weight blocks per output block: input blocks, SPARSE sets, or one in depthwise."""
        if self.mode == spec.MODE_DEPTHWISE:
            return 1
        return self.input_pairs if self.sparse else self.ib

    @property
    def unit_bytes(self):
        return spec.SPARSE_SET_BYTES if self.sparse else self.pair_bytes

    @property
    def weight_bytes(self):
        return self.ob * self.weight_units * self.unit_bytes

    @property
    def winograd_s2(self):
        """F(2x2,3x3) with STRIDE2, which runs as F(3x3,2x2) on the four polyphase components."""
        return self.mode == spec.MODE_F2 and bool(self.stride2)

    @property
    def tile(self):
        if self.winograd_s2:
            return 3, 3
        if self.mode == spec.MODE_F2:
            return 2, 2
        if self.mode == spec.MODE_F4:
            return 4, 4
        return 16, 1

    @property
    def row_tile_mode(self):
        return self.mode in spec.ROW_TILE_MODES

    @property
    def tc(self):
        return ceil_div(self.out_w, self.tile[0])

    @property
    def tr(self):
        if self.pooled:
            return ceil_div(2 * self.final_h, self.tile[1])
        return ceil_div(self.out_h, self.tile[1])

    @property
    def effective_w(self):
        """Image columns that loads read; stride-2 Winograd pads past the last column a stored output reads."""
        if self.winograd_s2:
            return min(self.in_w, 2 * self.out_w + 1 - self.padding)
        return self.in_w

    @property
    def effective_h(self):
        if self.winograd_s2:
            return min(self.in_h, 2 * self.out_h + 1 - self.padding)
        return self.in_h

    @property
    def passes(self):
        """Passes per (output block, input block) pair of each batch."""
        if self.mode in (spec.MODE_DIRECT, spec.MODE_DEPTHWISE):
            return 9
        if self.mode == spec.MODE_F4:
            return 3
        return 4 if self.winograd_s2 else 1

    @property
    def pooled(self):
        return self.pool in (spec.POOL_MAX, spec.POOL_AVG)

    @property
    def final_w(self):
        return self.out_w // 2 if self.pooled else self.out_w

    @property
    def final_h(self):
        return self.out_h // 2 if self.pooled else self.out_h

    @property
    def pixel_bytes(self):
        return 16 if self.fmt else 8

    @property
    def pair_bytes(self):
        # A depthwise FP16 block is 144 bytes of kernels and 16 of zeros, as the weight block table gives
        if self.mode == spec.MODE_DEPTHWISE:
            return 160 if self.fmt else 96
        if self.kernel == 1:
            size = 64
        else:
            size = 576
        return size * (2 if self.fmt else 1)

    @property
    def band_in_rows(self):
        return (self.band_rows * self.tile[1] - 1) * self.stride + self.kernel

    @property
    def strip_width(self):
        """Tile columns of a full strip: STRIP_TILES, or TC when it is 0 or at least TC."""
        if self.strip_tiles == 0:
            return self.tc
        return min(self.strip_tiles, self.tc)

    @property
    def strips(self):
        return ceil_div(self.tc, max(self.strip_width, 1))

    def strip_tile_columns(self, strip):
        first = strip * self.strip_width
        return first, min(first + self.strip_width, self.tc)

    @property
    def band_in_cols(self):
        return (self.strip_width * self.tile[0] - 1) * self.stride + self.kernel

    def words_per_row(self, pixels):
        return pixels if self.fmt else ceil_div(pixels, 2)

    @property
    def bands(self):
        return ceil_div(self.tr, max(self.band_rows, 1))

    @property
    def streams(self):
        """Depthwise layers ignore STREAM and run in the resident order."""
        return bool(self.stream) and self.mode != spec.MODE_DEPTHWISE

    # Scratchpad regions as name -> (base, row pitch, plane pitch, planes, rows, words per row).
    # kept overrides the KEEP bit, for placing a region before the descriptor is final.
    def regions(self, kept=None):
        tw, th = self.tile
        if kept is None:
            kept = self.keeps_input()
        if self.streams:
            in_planes = self.ib if kept else min(self.blocks, self.ib)
            out_planes = self.ob
        else:
            in_planes = self.blocks if self.mode == spec.MODE_DEPTHWISE else self.ib
            out_planes = self.blocks
        res_rows = self.band_rows * th
        res_pixels = self.strip_width * tw
        out_rows = res_rows // 2 if self.pooled else res_rows
        out_pixels = res_pixels // 2 if self.pooled else res_pixels
        shapes = {
            "IN": (self.in_rp, self.in_pp, in_planes, self.band_in_rows, self.words_per_row(self.band_in_cols)),
            "RES": (self.res_rp, self.res_pp, out_planes, res_rows, self.words_per_row(res_pixels)),
            "OUT": (self.out_rp, self.out_pp, out_planes, out_rows, self.words_per_row(out_pixels)),
        }
        bases = {
            "IN0": self.in_base0,
            "IN1": self.in_base1,
            "RES0": self.res_base0,
            "RES1": self.res_base1,
            "OUT0": self.out_base0,
            "OUT1": self.out_base1,
        }
        result = {}
        for name, base in bases.items():
            if name.startswith("RES") and not self.res:
                continue
            result[name] = (base,) + shapes[name[:-1]]
        return result

    def keeps_input(self):
        """KEEP takes effect only in a layer that streams; every other layer ignores it."""
        return self.streams and bool(self.keep)

    def filled_regions(self):
        """Regions with the extent that the layer fills, which is the extent that the checks use."""
        return self.regions()

    @staticmethod
    def region_extent(region):
        base, row_pitch, plane_pitch, planes, rows, words = region
        return base, base + (planes - 1) * plane_pitch + (rows - 1) * row_pitch + words - 1

    # Scratchpad word extents of resident source and destination tensors
    def spad_tensors(self):
        tensors = {}
        if self.src_spad:
            start = self.in_addr & 0xFFFFF
            last = start + (self.ib - 1) * self.in_plane_pitch + (self.in_h - 1) * self.in_row_pitch
            last += self.in_w * self.pixel_bytes - 1
            tensors["SRC"] = (start // 16, last // 16)
        if self.dst_spad:
            start = self.out_addr & 0xFFFFF
            last = start + (self.ob - 1) * self.out_plane_pitch + (self.final_h - 1) * self.out_row_pitch
            last += self.words_per_row(self.final_w) * 16 - 1
            tensors["DST"] = (start // 16, last // 16)
        return tensors

    def group_sizes(self):
        """Largest weight group or chunk: (weight bytes, parameter records)."""
        if self.streams:
            blocks = min(self.blocks, self.ib)
            if self.sparse:
                return ceil_div(blocks, 2) * spec.SPARSE_SET_BYTES, spec.LANES
            return blocks * self.pair_bytes, spec.LANES
        blocks = min(self.blocks, self.ob)
        return blocks * self.weight_units * self.unit_bytes, blocks * spec.LANES

    def chunk_units(self):
        """Weight blocks of each chunk of the streaming order, longer chunks first: input blocks, or pairs with SPARSE."""
        if self.sparse:
            units = self.input_pairs
            count = 1 if self.blocks >= self.ib else ceil_div(units, max(self.blocks // 2, 1))
        else:
            units = self.ib
            count = ceil_div(units, max(self.blocks, 1))
        size, longer = divmod(units, count)
        return [size + 1] * longer + [size] * (count - longer)

    def chunk_blocks(self):
        """Input blocks of each chunk; with SPARSE and an odd IB the last chunk has one block fewer than its pairs."""
        units = self.chunk_units()
        if not self.sparse:
            return units
        blocks = [2 * pairs for pairs in units]
        blocks[-1] -= 2 * self.input_pairs - self.ib
        return blocks

    def tile_steps(self):
        """Tile steps of an INT8 layer: one per tile, pass and weight block (a pair of input blocks in SPARSE)."""
        if self.fmt != spec.FMT_INT8:
            raise ValueError("tile steps are counted for INT8 layers only")
        return self.tc * self.tr * self.ob * self.weight_units * self.passes

    def read_minimum(self):
        """Bytes and 32-byte beats that the layer must read at least.

        Weights, parameters and the residual count once. The input counts once, or once per output block in
        a streaming layer with KEEP clear, because each of its chunks loads its own input rows.
        """
        spans = [(self.wgt_addr, self.weight_bytes), (self.par_addr, self.ob * spec.LANES * spec.PAR_RECORD_BYTES)]
        row_bytes = self.effective_w * self.pixel_bytes
        inputs = []
        if not self.src_spad:
            for block in range(self.ib):
                for row in range(self.effective_h):
                    inputs.append((self.in_addr + block * self.in_plane_pitch + row * self.in_row_pitch, row_bytes))
        spans += inputs
        if self.res:
            row_bytes = self.out_w * self.pixel_bytes
            for block in range(self.ob):
                for row in range(self.out_h):
                    spans.append((self.res_addr + block * self.res_plane_pitch + row * self.res_row_pitch, row_bytes))

        repeats = self.ob - 1 if self.streams and not self.keep else 0
        size = sum(count for _, count in spans) + repeats * sum(count for _, count in inputs)
        return size, shared_beats(spans) + repeats * shared_beats(inputs)

    def check(self):
        """Number of the first failed check, or 0 for a valid descriptor."""
        if self.mode >= 6:
            return spec.CHECK_MODE
        if self.mode == spec.MODE_F4 and self.fmt == spec.FMT_INT8:
            return spec.CHECK_FMT_MODE
        if self.sparse and (self.fmt == spec.FMT_FP16 or self.mode != spec.MODE_F2):
            return spec.CHECK_FMT_MODE
        if self.stride2 and (self.mode in (spec.MODE_F4, spec.MODE_MATMUL) or self.sparse):
            return spec.CHECK_STRIDE_MODE
        if self.pad and self.mode in (spec.MODE_1X1, spec.MODE_MATMUL):
            return spec.CHECK_PAD_MODE
        if self.pool == 3 or (self.pooled and (self.out_w < 2 or self.out_h < 2 or self.winograd_s2)):
            return spec.CHECK_POOL
        if not (1 <= self.in_w <= spec.MAX_DIM and 1 <= self.in_h <= spec.MAX_DIM):
            return spec.CHECK_SIZE
        if self.out_w < 1 or self.out_h < 1 or (self.mode == spec.MODE_MATMUL and self.in_h != 1):
            return spec.CHECK_SIZE
        if not (1 <= self.in_c <= spec.MAX_CHANNELS and 1 <= self.out_c <= spec.MAX_CHANNELS):
            return spec.CHECK_CHANNELS
        if self.mode == spec.MODE_DEPTHWISE and self.in_c != self.out_c:
            return spec.CHECK_CHANNELS
        if self.band_rows == 0 or (self.pooled and self.row_tile_mode and self.band_rows % 2):
            return spec.CHECK_BAND
        if self.blocks == 0 or (not self.streams and self.blocks > spec.MAX_BLOCKS_RESIDENT):
            return spec.CHECK_BLOCKS
        if self.sparse and self.streams and self.blocks % 2 and self.blocks < self.ib:
            return spec.CHECK_BLOCKS
        regions = self.regions()
        extents = {name: self.region_extent(region) for name, region in regions.items()}
        tensors = self.spad_tensors()
        if any(last >= spec.SPAD_WORDS for _, last in list(extents.values()) + list(tensors.values())):
            return spec.CHECK_REGION_FIT
        names = sorted(extents)
        for index, first in enumerate(names):
            for second in names[index + 1:]:
                if overlaps(extents[first], extents[second]):
                    return spec.CHECK_OVERLAP
        for tensor in tensors.values():
            if any(overlaps(tensor, extent) for extent in extents.values()):
                return spec.CHECK_OVERLAP
        weight_bytes, records = self.group_sizes()
        if weight_bytes > spec.WGT_HALF_BYTES or records > spec.PAR_HALF_RECORDS:
            return spec.CHECK_GROUP_FIT
        for region in regions.values():
            _, row_pitch, plane_pitch, planes, rows, words = region
            if row_pitch < words:
                return spec.CHECK_PITCH
            if planes > 1 and plane_pitch < rows * row_pitch:
                return spec.CHECK_PITCH
        if self.strip_tiles % 2:
            return spec.CHECK_STRIP
        return 0


def shared_beats(spans):
    """32-byte beats of byte spans, each beat counted once where neighbouring spans share it."""
    beat = spec.AXI_BEAT_BYTES
    beats = 0
    last = -1
    for first_beat, last_beat in sorted((addr // beat, (addr + size - 1) // beat) for addr, size in spans):
        if last_beat <= last:
            continue
        beats += last_beat - max(first_beat, last + 1) + 1
        last = last_beat
    return beats


def overlaps(first, second):
    return first[0] <= second[1] and second[0] <= first[1]
