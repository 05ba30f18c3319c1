#!/usr/bin/env python3
"""Build top-level testbench cases (mem.hex, script.txt, expect.hex) from case files."""
import argparse
import copy
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fp_layer  # noqa: E402
import layer  # noqa: E402
import memimage  # noqa: E402
import sparse  # noqa: E402
import spec  # noqa: E402
from block import RESET_REGS, Block, ModelError  # noqa: E402
from descriptor import Descriptor, ceil_div  # noqa: E402

LOW_BASE = 0x00_2000_0000
HIGH_BASE = 0x13_4000_0000
RING_LOW = 0x00_0001_0000
RING_HIGH = 0x0A_0000_4000
SPAD_BYTES = spec.SPAD_WORDS * spec.SPAD_WORD_BYTES


class CaseError(Exception):
    pass


# Case file defaults of one layer
LAYER_DEFAULTS = {
    "mode": "direct",
    "stride2": 0,
    "pad": 0,
    "act": "none",
    "pool": "none",
    "res": 0,
    "stream": 0,
    "src": "mem",
    "dst": "mem",
    "fence": 0,
    "irq": None,
    "event_wait": 0,
    "event_set": 0,
    "band_rows": None,
    "blocks": None,
    "zp_in": None,
    "zp_out": None,
    "zp_res": None,
    "weight_range": 127,
    "input_range": [-128, 127],
    "overrides": {},
    "expect_check": 0,
    "row_pitch_mod": 4,
    "fmt": "int8",
    "strip_tiles": 0,
    "fp_input": 1.0,
    "fp_weight": None,
    "fp_residual": 2.0,
    "fp_special_rate": {},
    "fp_subnormal_rate": {},
    "fp_set": [],
    "fp_input_max": False,
    "fp_params": None,
    "fp_leaky": 0.125,
    "fp_res_scale": 0.5,
    "sparse": False,
    "sparse_values": [sparse.VALUE_MIN, sparse.VALUE_MAX],
    "sparse_selects": "random",
    "sparse_odd_selects": "clear",
    "zero_odd_blocks": False,
}

# FP16 specials drawn by fp_special_rate: infinities, quiet and signalling NaNs, negative zero
FP16_SPECIALS = np.array([0x7C00, 0xFC00, 0x7E00, 0x7C01, 0xFE00, 0x8000], dtype=np.uint16)
FP16_MAX = 0x7BFF

# Post-processing values that random_leaky_res layers draw: FP32 slopes and residual scales (infinities,
# NaNs, zeros of both signs and subnormals among them), and INT8 leaky and residual multipliers with shifts
FP_SLOPES = ["bf000000", "00000000", "80000000", "40700000", "3e000000", "3f800000", "00000001", "00400000",
             "37800000", "7f800000", "ff800000", "7fc00000", "7f800001", "7149f2ca"]
FP_RES_SCALES = ["3f000000", "bf400000", "40400000", "3a800000", "c0000000", "00000000", "3f800000",
                 "447a0000", "00000001", "7f800000", "7fc00000"]
INT8_LEAKY = [(32767, 0), (-32768, 0), (32767, 63), (-32768, 63), (0, 0), (1, 0), (-1, 0), (16384, 15),
              (-20000, 16), (3000, 14), (32767, 15), (1, 63)]
INT8_RES = [(2147483647, 63), (-2147483648, 31), (1, 0), (-1, 0), (1 << 20, 22), (-(1 << 21), 22),
            (2147483647, 0), (-2147483648, 40)]


class Allocator:
    """Bump allocation of memory with gaps and deliberate misalignment."""

    def __init__(self, rng, base):
        self.rng = rng
        self.cursor = base

    def take(self, size, align=1, offset=None):
        gap = int(self.rng.integers(64, 256))
        addr = self.cursor + gap
        addr = (addr + 31) // 32 * 32
        if offset is None:
            offset = int(self.rng.integers(1, 32)) | 1
        addr = (addr + align - 1) // align * align + (offset if align == 1 else 0)
        self.cursor = addr + size
        return addr


def fp32_bits(value):
    """FP32 bits of a number, or of a hex string such as '80000000' for -0."""
    if isinstance(value, str):
        return int(value, 16)
    return int(np.float32(value).view(np.uint32))


def fp_layer_params(bias, scale):
    data = bytearray()
    for b, s in zip(bias, scale):
        data += np.float32(b).tobytes() + np.float32(s).tobytes() + bytes(8)
    return bytes(data)


def random_bytes(rng, count):
    return rng.integers(0, 256, size=count, dtype=np.uint8).tobytes()


def explicit_params(records, table):
    """Parameter records from a case's list of [bias, multiplier, shift], repeated over the channels."""
    data = bytearray()
    for channel in range(records):
        bias, mult, shift = (int(value) for value in table[channel % len(table)])
        data += np.array([bias, mult], dtype="<i4").tobytes() + bytes([shift & 0x3F]) + bytes(7)
    return bytes(data)


def contrast_params(peak, bias, mult, shift):
    """Odd output blocks: the multiplier's sign flipped, the bias moved by a third of the peak, the shift 3 lower."""
    bias = bias - peak // 3 if bias >= 0 else bias + peak // 3
    if shift >= 3:
        mult >>= 3
        shift -= 3
    return bias, -mult, shift


class Case:
    def __init__(self, name, data):
        self.name = name
        self.data = data
        self.rng = np.random.default_rng(int(data.get("seed", 1)))
        self.memory = memimage.Memory()
        self.lines = []
        self.layers = []
        self.low = Allocator(self.rng, LOW_BASE)
        self.high = Allocator(self.rng, HIGH_BASE)
        axi = data.get("axi", [8, 4, 0, 0, 0])
        self.axi = [int(v) for v in axi]

    # Tensor placement in memory
    def place_tensor(self, blocks, height, width, high=False, page=False, pixel_bytes=8, fixed=None):
        allocator = self.high if high else self.low
        row_bytes = width * pixel_bytes
        if fixed is not None:
            return self.place_fixed(blocks, height, row_bytes, fixed)
        row_pitch = row_bytes + int(self.rng.choice([0, 3, 8, 24, 37]))
        plane_pitch = height * row_pitch + int(self.rng.choice([0, 5, 64, 131]))
        size = (blocks - 1) * plane_pitch + (height - 1) * row_pitch + row_bytes
        if page:
            if size > spec.AXI_PAGE_BYTES - 64:
                raise CaseError("a tensor meant to fit one page is too large")
            start = allocator.cursor
            first = (start + spec.AXI_PAGE_BYTES) // spec.AXI_PAGE_BYTES * spec.AXI_PAGE_BYTES
            allocator.cursor = first
            addr = allocator.take(size)
            if addr // spec.AXI_PAGE_BYTES != (addr + size - 1) // spec.AXI_PAGE_BYTES:
                allocator.cursor = first + spec.AXI_PAGE_BYTES
                addr = allocator.take(size)
        else:
            addr = allocator.take(size)
        self.fill_garbage(addr, size)
        return addr, row_pitch, plane_pitch

    def place_fixed(self, blocks, height, row_bytes, fixed):
        """A tensor at the address and pitches that a case gives, with random bytes over each of its rows only."""
        addr, row_pitch, plane_pitch = (int(value, 0) if isinstance(value, str) else int(value) for value in fixed)
        if not (0 <= row_pitch < 1 << 32 and 0 <= plane_pitch < 1 << 32):
            raise CaseError("a placed tensor needs 32-bit pitches")
        rows = list(memimage.tensor_rows(addr, row_pitch, plane_pitch, blocks, height, row_bytes, 1))
        if addr < 0 or max(start + count for start, count in rows) > 1 << 40:
            raise CaseError("a placed tensor must lie within the 40-bit address space")
        for start, count in rows:
            self.fill_garbage(start, count)
        return addr, row_pitch, plane_pitch

    def placement(self, item, tensor):
        """The fixed [address, row pitch, plane pitch] of a tensor from the layer's place key, or None."""
        return item.get("place", {}).get(tensor)

    def fill_garbage(self, addr, size):
        first = addr // 32 * 32
        last = (addr + size + 31) // 32 * 32
        self.memory.write(first, random_bytes(self.rng, last - first))

    # Layer construction
    def random_layer(self, previous=None):
        """A valid layer drawn from the case seed, optionally reading the previous layer's output."""
        rng = self.rng
        data = self.data
        fp16 = bool(data.get("random_fp16", False))
        formats = data.get("random_formats")
        size = data.get("random_size", {})
        width_range = size.get("width", [1, 40])
        height_range = size.get("height", [1, 20])
        channel_range = size.get("channels", [1, 24])
        unit_rate = float(data.get("random_unit_rate", 0.0))
        strip_rate = float(data.get("random_strip_rate", 0.0))
        fence_rate = float(data.get("random_fence_rate", 0.0))
        s2_rate = float(data.get("random_f2_stride2_rate", 0.0))
        source = self.probe(previous) if previous is not None else None
        while True:
            # Format and mode
            if source is not None:
                fp16 = previous["fmt"] == "fp16"
            elif formats:
                fp16 = str(rng.choice(formats)) == "fp16"
            modes = ["direct", "f2", "depthwise", "1x1", "matmul"]
            if fp16:
                modes.insert(2, "f4")
            if "random_modes" in data:
                modes = [mode for mode in data["random_modes"] if fp16 or mode != "f4"]
            if source is not None and source.final_h != 1:
                modes = [mode for mode in modes if mode != "matmul"]
            mode = str(rng.choice(modes))
            kernel = 1 if mode in ("1x1", "matmul") else 3
            item = {
                "mode": mode,
                "stride2": int(mode in ("direct", "depthwise", "1x1") and rng.random() < 0.4),
            }
            if mode == "f2" and s2_rate:
                item["stride2"] = int(rng.random() < s2_rate)
            item.update({
                "pad": int(kernel == 3 and rng.random() < 0.6),
                "act": str(rng.choice(["none", "relu", "relu6", "leaky"])),
                "pool": str(rng.choice(["none", "none", "max", "avg"])),
                "res": int(rng.random() < 0.3),
                "stream": int(mode != "depthwise" and rng.random() < float(data.get("random_stream_rate", 0.2))),
            })
            if mode == "f2" and item["stride2"]:
                item["pool"] = "none"

            # Shape
            if source is None:
                width = int(rng.integers(width_range[0], width_range[1] + 1))
                height = 1 if mode == "matmul" else int(rng.integers(height_range[0], height_range[1] + 1))
                in_c = int(rng.integers(channel_range[0], channel_range[1] + 1))
            else:
                width, height = source.final_w, source.final_h
                in_c = int(rng.integers(max(1, source.out_c - 4), source.ob * spec.LANES + 1))
            out_c = in_c if mode == "depthwise" else int(rng.integers(channel_range[0], channel_range[1] + 1))
            if source is None and unit_rate and rng.random() < unit_rate:
                # Pick the input size that gives an output of width or height one
                unit = 1 if item["pad"] or kernel == 1 else 3
                side = int(rng.integers(0, 3))
                if side != 1:
                    width = unit
                if side != 0 and mode != "matmul":
                    height = unit
            item["in"] = [width, height, in_c]
            item["out_c"] = out_c
            if fp16:
                item["fmt"] = "fp16"
            probe = Descriptor(
                mode=spec.MODE_NAMES[mode],
                stride2=item["stride2"],
                pad=item["pad"],
                pool=spec.POOL_NAMES[item["pool"]],
                in_w=width,
                in_h=height,
                in_c=in_c,
                out_c=out_c,
            )
            if probe.out_w < 1 or probe.out_h < 1:
                continue
            if probe.pooled and (probe.out_w < 2 or probe.out_h < 2):
                continue
            rows = list(range(1, probe.tr + 1))
            if probe.pooled and probe.row_tile_mode:
                rows = [value for value in rows if value % 2 == 0]
            item["band_rows"] = int(rng.choice(rows))
            item["blocks"] = int(rng.integers(1, (probe.ib if item["stream"] else probe.ob) + 1))
            if data.get("random_keep_input") and item["stream"]:
                item["keep_input"] = True
            if data.get("random_stream_shape") and item["stream"]:
                # Several chunks with a short last one, and several bands where the layer has the rows
                uneven = [blocks for blocks in range(2, probe.ib) if probe.ib % blocks]
                item["blocks"] = int(rng.choice(uneven)) if uneven else 1
                if len(rows) > 1:
                    item["band_rows"] = int(rng.choice(rows[: max(1, len(rows) // 2)]))

            # Column strips, fence
            if strip_rate and rng.random() < strip_rate and probe.tc >= 3:
                item["strip_tiles"] = 2 * int(rng.integers(1, (probe.tc - 1) // 2 + 1))
            if source is not None:
                item["src"] = "spad"
                item["fence"] = 1
            elif fence_rate:
                item["fence"] = int(rng.random() < fence_rate)
            if "random_pitch_mod" in data:
                item["row_pitch_mod"] = int(rng.choice(data["random_pitch_mod"]))

            # Leaky ReLU and residual add, with values that change from layer to layer
            if data.get("random_leaky_res"):
                item["act"] = "leaky" if rng.random() < 0.75 else str(rng.choice(["none", "relu", "relu6"]))
                item["res"] = int(rng.random() < 0.6)
                if fp16:
                    item["fp_leaky"] = FP_SLOPES[int(rng.integers(0, len(FP_SLOPES)))]
                    item["fp_res_scale"] = FP_RES_SCALES[int(rng.integers(0, len(FP_RES_SCALES)))]
                else:
                    mult, shift = INT8_LEAKY[int(rng.integers(0, len(INT8_LEAKY)))]
                    res_mult, res_shift = INT8_RES[int(rng.integers(0, len(INT8_RES)))]
                    item["overrides"] = {"leaky_mult": mult, "leaky_shift": shift}
                    if item["res"]:
                        item["overrides"].update({"res_mult": res_mult, "res_shift": res_shift})
            return item

    def probe(self, item):
        """Derived sizes of a drawn layer."""
        width, height, in_c = item["in"]
        return Descriptor(
            mode=spec.MODE_NAMES[item["mode"]],
            stride2=int(item["stride2"]),
            pad=int(item["pad"]),
            pool=spec.POOL_NAMES[item["pool"]],
            in_w=width,
            in_h=height,
            in_c=in_c,
            out_c=int(item["out_c"]),
        )

    def build_layers(self):
        # Random bytes where a case wants memory distinct from every tensor
        for addr, size in self.data.get("random_fill", []):
            self.fill_garbage(int(addr, 0) if isinstance(addr, str) else int(addr), int(size))

        specs = []
        chain_rate = float(self.data.get("random_chain_rate", 0.0))
        for _ in range(int(self.data.get("random_layers", 0))):
            # Chain through the scratchpad only from a layer that reads memory
            previous = None
            if chain_rate and specs and specs[-1]["src"] != "spad" and self.rng.random() < chain_rate:
                previous = specs[-1]
                previous["dst"] = "spad"
            item = dict(LAYER_DEFAULTS)
            item.update(self.random_layer(previous))
            specs.append(item)
        for raw in self.data.get("layers", []):
            item = dict(LAYER_DEFAULTS)
            item.update(raw)
            specs.append(item)
        for number, item in enumerate(specs):
            # A scratchpad input comes from the layer before, or from the layer that src_layer names
            self.source = int(item.get("src_layer", number - 1))
            previous_out = self.layers[self.source][2]["out"] if number else None
            desc, arrays = self.build_layer(item, number, previous_out)
            self.layers.append((item, desc, arrays))

    def build_layer(self, item, number, previous_out):
        rng = self.rng
        desc = Descriptor()
        desc.mode = spec.MODE_NAMES[item["mode"]]
        desc.fmt = spec.FMT_FP16 if item["fmt"] == "fp16" else spec.FMT_INT8
        desc.strip_tiles = int(item["strip_tiles"])
        desc.stride2 = int(item["stride2"])
        desc.pad = int(item["pad"])
        desc.act = spec.ACT_NAMES[item["act"]]
        desc.pool = spec.POOL_NAMES[item["pool"]]
        desc.res = int(item["res"])
        desc.stream = 0 if item["stream"] == "auto" else int(item["stream"])
        desc.fence = int(item["fence"])
        desc.sparse = int(bool(item["sparse"]))
        desc.event_wait = int(item["event_wait"])
        desc.event_set = int(item["event_set"])
        in_w, in_h, in_c = item["in"]
        desc.in_w, desc.in_h, desc.in_c = in_w, in_h, in_c
        desc.out_c = int(item["out_c"])
        desc.zp_in = int(item["zp_in"]) if item["zp_in"] is not None else int(rng.integers(-20, 21))
        desc.zp_out = int(item["zp_out"]) if item["zp_out"] is not None else int(rng.integers(-10, 11))
        desc.zp_res = int(item["zp_res"]) if item["zp_res"] is not None else int(rng.integers(-10, 11))
        high = bool(self.data.get("high_addresses", False))

        # Input tensor
        if item["src"] == "spad":
            if previous_out is None:
                raise CaseError("a scratchpad source needs an earlier layer")
            x = previous_out
            if x.shape[0] < desc.ib * 8 or x.shape[1:] != (in_h, in_w):
                raise CaseError("the scratchpad source does not match the earlier layer's output")
            desc.src_spad = 1
        elif item["src"] == "out":
            # An earlier layer's output in memory, so only FENCE or an event wait orders the read after its stores
            source = self.layers[self.source][1] if number else None
            if source is None or source.dst_spad or source.fmt != desc.fmt:
                raise CaseError("a source in memory needs an earlier layer of the same format that writes memory")
            x = previous_out
            if x.shape[0] < desc.ib * 8 or x.shape[1:] != (in_h, in_w):
                raise CaseError("the source in memory does not match the earlier layer's output")
            desc.in_addr = source.out_addr
            desc.in_row_pitch, desc.in_plane_pitch = source.out_row_pitch, source.out_plane_pitch
        else:
            if desc.fmt == spec.FMT_FP16:
                x = self.fp16_input(desc, item)
            else:
                low, high_value = item["input_range"]
                x = rng.integers(low, high_value + 1, size=(desc.ib * 8, in_h, in_w)).astype(np.int64)
                x[desc.in_c :] = rng.integers(-128, 128, size=x[desc.in_c :].shape)
            addr, row_pitch, plane_pitch = self.place_tensor(
                desc.ib,
                in_h,
                in_w,
                high=high and number % 2 == 0,
                pixel_bytes=desc.pixel_bytes,
                fixed=self.placement(item, "in"),
            )
            desc.in_addr, desc.in_row_pitch, desc.in_plane_pitch = addr, row_pitch, plane_pitch
            memimage.write_tensor(self.memory, addr, row_pitch, plane_pitch, x)
        if desc.fmt == spec.FMT_FP16:
            return self.build_fp16_layer(item, number, desc, x)

        # Weights
        dense = None
        if desc.sparse and not item.get("sparse_from_dense"):
            raw = self.sparse_sets(desc, item)
            size = len(raw)
        else:
            dense_desc = copy.copy(desc)
            dense_desc.sparse = 0
            pairs = desc.ob if desc.mode == spec.MODE_DEPTHWISE else desc.ob * desc.ib
            limit = int(item["weight_range"])
            raw = bytearray(rng.integers(-limit, limit + 1, size=pairs * desc.pair_bytes).astype(np.int8).tobytes())
            if desc.mode == spec.MODE_DEPTHWISE:
                for block in range(desc.ob):
                    start = block * desc.pair_bytes + 72
                    raw[start : block * desc.pair_bytes + desc.pair_bytes] = bytes(desc.pair_bytes - 72)
            elif item.get("extreme_weights"):
                raw[:] = bytes([0x80]) * len(raw)
            size = len(raw)
            if item["zero_odd_blocks"]:
                self.zero_odd_blocks(dense_desc, raw)
                # Reserve the room of the sets, so that a SPARSE twin places every later tensor at the same address
                size = max(size, desc.ob * desc.input_pairs * spec.SPARSE_SET_BYTES)
            if desc.sparse:
                dense = (dense_desc, bytes(raw))
                raw = sparse.pack_sets(*sparse.sets_from_dense(dense_desc, bytes(raw)))
        desc.wgt_addr = self.low.take(size)
        self.memory.write(desc.wgt_addr, bytes(raw))

        # Residual
        res = None
        if desc.res:
            res = rng.integers(-128, 128, size=(desc.ob * 8, desc.out_h, desc.out_w)).astype(np.int64)
            addr, row_pitch, plane_pitch = self.place_tensor(
                desc.ob, desc.out_h, desc.out_w, fixed=self.placement(item, "res")
            )
            desc.res_addr, desc.res_row_pitch, desc.res_plane_pitch = addr, row_pitch, plane_pitch
            memimage.write_tensor(self.memory, addr, row_pitch, plane_pitch, res)
            desc.res_mult = int(rng.integers(1 << 19, 1 << 21)) * int(rng.choice([-1, 1]))
            desc.res_shift = 22
        desc.leaky_mult = int(rng.integers(1000, 20000))
        desc.leaky_shift = int(rng.integers(15, 18))
        desc.relu6_max = int(rng.integers(20, 100))

        # Parameters scaled to the layer's sums, those of a twin from its dense kernels
        if dense is not None:
            params = self.choose_params(dense[0], x, dense[1], item)
        else:
            params = self.choose_params(desc, x, bytes(raw), item)
        desc.par_addr = self.low.take(len(params))
        self.memory.write(desc.par_addr, params)

        # Output tensor
        if item["dst"] == "spad":
            desc.dst_spad = 1
        else:
            page = bool(item.get("out_in_page", False))
            addr, row_pitch, plane_pitch = self.place_tensor(
                desc.ob,
                desc.final_h,
                desc.final_w,
                high=high and number % 2 == 1,
                page=page,
                fixed=self.placement(item, "out"),
            )
            desc.out_addr, desc.out_row_pitch, desc.out_plane_pitch = addr, row_pitch, plane_pitch

        return self.finish_layer(item, number, desc, x, bytes(raw), params, res, dense)

    def zero_odd_blocks(self, desc, raw):
        """Clear the kernels of input blocks 1, 3, 5, ... of every output block of a dense 3x3 layer."""
        if desc.kernel != 3 or desc.mode == spec.MODE_DEPTHWISE:
            raise CaseError("zero_odd_blocks needs a 3x3 layer with input blocks")
        for ob in range(desc.ob):
            for ib in range(1, desc.ib, 2):
                start = (ob * desc.ib + ib) * desc.pair_bytes
                raw[start : start + desc.pair_bytes] = bytes(desc.pair_bytes)

    def sparse_sets(self, desc, item):
        """Random pruned sets: values from sparse_values, selects random, clear or set.

        With an odd IB the last pair has no second block, and its selects stay clear unless
        sparse_odd_selects is "set", which makes them name lanes that must contribute nothing.
        """
        rng = self.rng
        if desc.fmt != spec.FMT_INT8:
            raise CaseError("sparse sets are INT8 weights")
        low, high = (int(value) for value in item["sparse_values"])
        if not sparse.VALUE_MIN <= low <= high <= sparse.VALUE_MAX:
            raise CaseError("sparse_values must lie within -2048 to 2047")
        shape = (desc.ob, desc.input_pairs, sparse.POSITIONS, spec.LANES, spec.LANES)
        values = rng.integers(low, high + 1, size=shape)
        kind = item["sparse_selects"]
        if kind == "random":
            selects = rng.integers(0, 2, size=shape)
        elif kind in ("clear", "set"):
            selects = np.full(shape, int(kind == "set"))
        else:
            raise CaseError(f"unknown sparse_selects {kind}")
        if desc.ib % 2:
            odd = item["sparse_odd_selects"]
            if odd not in ("clear", "set"):
                raise CaseError(f"unknown sparse_odd_selects {odd}")
            selects[:, -1] = int(odd == "set")
        return sparse.pack_sets(values, selects)

    def finish_layer(self, item, number, desc, x, raw, params, res, dense=None):
        # Scratchpad plan
        reserved = []
        if desc.dst_spad:
            reserved.append(self.place_spad_tensor(desc, item.get("dst_last_word")))
        if desc.src_spad:
            source = self.layers[self.source][1]
            desc.in_addr = source.out_addr
            desc.in_row_pitch = source.out_row_pitch
            desc.in_plane_pitch = source.out_plane_pitch
            reserved.append(source.spad_tensors()["DST"])
            if item.get("src_last_word") is not None:
                # Move the source tensor so that its last word is the given one
                desc.in_addr += (int(item["src_last_word"]) - desc.spad_tensors()["SRC"][1]) * spec.SPAD_WORD_BYTES
                reserved.append(desc.spad_tensors()["SRC"])
        pins, floor = self.region_pins(item)
        if item["stream"] == "auto":
            # Choose the streaming order only where the resident order does not fit, as software does
            try:
                self.plan_regions(desc, item, reserved, pins, floor)
            except CaseError:
                desc.stream = 1
                self.plan_regions(desc, item, reserved, pins, floor)
        else:
            self.plan_regions(desc, item, reserved, pins, floor)

        desc.irq = int(item["irq"]) if item["irq"] is not None else 0
        sets = bool(desc.sparse)
        for field, value in item["overrides"].items():
            if not hasattr(desc, field):
                raise CaseError(f"unknown descriptor field {field}")
            setattr(desc, field, int(value))
        check = desc.check()
        if check != int(item["expect_check"]):
            raise CaseError(f"layer {number}: descriptor check gives {check}, the case expects {item['expect_check']}")
        if check == 0 and bool(desc.sparse) != sets:
            raise CaseError(f"layer {number}: an override of SPARSE on a valid layer leaves weights of the other kind")
        out = None
        below = None
        if check == 0:
            out = layer.run_layer(desc, x, raw, params, res)
            below = layer.below_zero(desc, x, raw, params, res)
            if desc.winograd_s2 and desc.fmt == spec.FMT_INT8:
                # Hold stride-2 Winograd to direct stride 2, which INT8 must equal bit for bit
                direct = copy.copy(desc)
                direct.mode = spec.MODE_DIRECT
                if not np.array_equal(out, layer.run_layer(direct, x, raw, params, res)):
                    raise CaseError(f"layer {number}: INT8 stride-2 Winograd differs from direct stride 2")
            if dense is not None:
                plain = copy.copy(desc)
                plain.sparse = 0
                if not np.array_equal(out, layer.run_layer(plain, x, dense[1], params, res)):
                    raise CaseError(f"layer {number}: SPARSE from the dense kernels differs from the dense layer")
        return desc, {"x": x, "out": out, "below_zero": below, "operands": (raw, params, res)}

    # FP16 layers
    def fp16_values(self, shape, scale, item, tensor):
        rng = self.rng
        bits = rng.uniform(-scale, scale, size=shape).astype(np.float16).view(np.uint16)
        rate = float(item["fp_subnormal_rate"].get(tensor, 0.0))
        if rate:
            pick = rng.random(shape) < rate
            subnormal = rng.integers(1, 0x400, size=shape) | (rng.integers(0, 2, size=shape) << 15)
            bits = np.where(pick, subnormal, bits)
        rate = float(item["fp_special_rate"].get(tensor, 0.0))
        if rate:
            pick = rng.random(shape) < rate
            bits = np.where(pick, FP16_SPECIALS[rng.integers(0, len(FP16_SPECIALS), size=shape)], bits)
        return bits.astype(np.uint16)

    def apply_sets(self, item, tensor, values):
        for name, index, bits in item["fp_set"]:
            if name == tensor:
                values[tuple(int(v) for v in index)] = int(str(bits), 16)
        return values

    def fp16_input(self, desc, item):
        rng = self.rng
        shape = (desc.ib * 8, desc.in_h, desc.in_w)
        if item["fp_input_max"]:
            # Largest finite inputs with signs that follow B^T, so transformed sums reach their bound
            _, tile, bt, _ = fp_layer.tile_shape(desc.mode if desc.mode in spec.WINOGRAD_MODES else spec.MODE_F4)
            step = tile - 2
            rows = np.sign(bt[0][(np.arange(desc.in_h) + desc.padding) % step])
            cols = np.sign(bt[0][(np.arange(desc.in_w) + desc.padding) % step])
            signs = np.outer(np.where(rows == 0, 1, rows), np.where(cols == 0, 1, cols))
            flip = rng.random(shape[0]) < 0.5
            bits = np.where((signs[None] < 0) ^ flip[:, None, None], 0x8000 | FP16_MAX, FP16_MAX)
            x = np.broadcast_to(bits, shape).astype(np.uint16).copy()
        else:
            x = self.fp16_values(shape, float(item["fp_input"]), item, "x")
        x[desc.in_c :] = rng.integers(0, 1 << 16, size=x[desc.in_c :].shape, dtype=np.uint16)
        return self.apply_sets(item, "x", x)

    def build_fp16_layer(self, item, number, desc, x):
        rng = self.rng
        lanes = spec.LANES
        k = desc.kernel
        fan_in = 9 if desc.mode == spec.MODE_DEPTHWISE else desc.in_c * k * k
        scale = item["fp_weight"] if item["fp_weight"] is not None else 2.0 / np.sqrt(fan_in)

        # Weights: random bits in unused lanes and outputs, zeros after a depthwise block's kernels
        if desc.mode == spec.MODE_DEPTHWISE:
            w = self.apply_sets(item, "w", self.fp16_values((desc.out_c, 3, 3), scale, item, "w"))
            blocks = np.zeros((desc.ob, desc.pair_bytes // 2), dtype=np.uint16)
            full = rng.integers(0, 1 << 16, size=(desc.ob * lanes, 9), dtype=np.uint16)
            full[: desc.out_c] = w.reshape(desc.out_c, 9)
            blocks[:, : lanes * 9] = full.reshape(desc.ob, lanes * 9)
        else:
            w = self.apply_sets(item, "w", self.fp16_values((desc.out_c, desc.in_c, k, k), scale, item, "w"))
            full = rng.integers(0, 1 << 16, size=(desc.ob * lanes, desc.ib * lanes, k * k), dtype=np.uint16)
            full[: desc.out_c, : desc.in_c] = w.reshape(desc.out_c, desc.in_c, k * k)
            blocks = np.ascontiguousarray(full.reshape(desc.ob, lanes, desc.ib, lanes, k * k).transpose(0, 2, 1, 3, 4))
            if item["zero_odd_blocks"]:
                if k != 3:
                    raise CaseError("zero_odd_blocks needs a 3x3 layer with input blocks")
                blocks[:, 1::2] = 0
        if item["zero_odd_blocks"] and desc.mode == spec.MODE_DEPTHWISE:
            raise CaseError("zero_odd_blocks needs a 3x3 layer with input blocks")
        raw = np.ascontiguousarray(blocks).astype("<u2").tobytes()
        desc.wgt_addr = self.low.take(len(raw))
        self.memory.write(desc.wgt_addr, raw)

        # Residual
        res = None
        if desc.res:
            res = self.fp16_values((desc.ob * lanes, desc.out_h, desc.out_w), float(item["fp_residual"]), item, "res")
            res = self.apply_sets(item, "res", res)
            addr, row_pitch, plane_pitch = self.place_tensor(
                desc.ob, desc.out_h, desc.out_w, pixel_bytes=16, fixed=self.placement(item, "res")
            )
            desc.res_addr, desc.res_row_pitch, desc.res_plane_pitch = addr, row_pitch, plane_pitch
            memimage.write_tensor(self.memory, addr, row_pitch, plane_pitch, res)
        desc.fp_leaky = fp32_bits(item["fp_leaky"])
        desc.fp_res_scale = fp32_bits(item["fp_res_scale"])

        # Parameters
        params = self.fp16_params(desc, x, raw, item)
        desc.par_addr = self.low.take(len(params))
        self.memory.write(desc.par_addr, params)

        # Output tensor
        high = bool(self.data.get("high_addresses", False))
        if item["dst"] == "spad":
            desc.dst_spad = 1
        else:
            addr, row_pitch, plane_pitch = self.place_tensor(
                desc.ob,
                desc.final_h,
                desc.final_w,
                high=high and number % 2 == 1,
                pixel_bytes=16,
                fixed=self.placement(item, "out"),
            )
            desc.out_addr, desc.out_row_pitch, desc.out_plane_pitch = addr, row_pitch, plane_pitch
        return self.finish_layer(item, number, desc, x, raw, params, res)

    def fp16_params(self, desc, x, raw, item):
        """FP32 bias and scale records: explicit, or scaled so that outputs span a few units."""
        rng = self.rng
        records = desc.ob * spec.LANES
        data = bytearray(records * spec.PAR_RECORD_BYTES)
        if item["fp_params"] is not None:
            table = item["fp_params"]
            values = [table[channel % len(table)] for channel in range(records)]
        else:
            scratch = copy.copy(desc)
            scratch.res = 0
            scratch.act = 0
            scratch.pool = 0
            zeros = np.zeros(records, dtype=np.float32)
            ones = np.ones(records, dtype=np.float32)
            with np.errstate(invalid="ignore", over="ignore"):
                y = fp_layer.run_fp16(scratch, x, raw, fp_layer_params(zeros, ones)).astype(np.float32)
            finite = np.where(np.isfinite(y), np.abs(y), 0)
            peak = finite.reshape(records, -1).max(axis=1) + np.float32(1e-3)
            scale = 4.0 / peak * rng.uniform(0.5, 2.0, size=records)
            bias = peak * rng.uniform(-0.25, 0.25, size=records)
            values = [[float(b), float(s)] for b, s in zip(bias, scale)]
        for channel, (bias, scale) in enumerate(values):
            record = fp32_bits(bias).to_bytes(4, "little") + fp32_bits(scale).to_bytes(4, "little")
            data[channel * 16 : channel * 16 + 8] = record
        return bytes(data)

    def choose_params(self, desc, x, raw, item):
        rng = self.rng
        records = desc.ob * 8
        if item.get("params"):
            return explicit_params(records, item["params"])
        data = bytearray(random_bytes(rng, records * spec.PAR_RECORD_BYTES))
        for channel in range(records):
            data[channel * 16 + 8 : channel * 16 + 16] = bytes(8)
        if desc.in_c > spec.MAX_CHANNELS or desc.out_c > spec.MAX_CHANNELS or desc.out_c == 0 or desc.in_c == 0:
            return bytes(data)
        scratch = copy.copy(desc)
        scratch.pool = 0
        scratch.pad = desc.pad if desc.mode not in (spec.MODE_1X1, spec.MODE_MATMUL) else 0
        scratch.stride2 = desc.stride2 if desc.mode not in (spec.MODE_F4, spec.MODE_MATMUL) else 0
        scratch.mode = min(desc.mode, spec.MODE_MATMUL)
        if scratch.mode == spec.MODE_DEPTHWISE and desc.in_c != desc.out_c:
            return bytes(data)
        if scratch.out_w < 1 or scratch.out_h < 1:
            return bytes(data)
        if desc.sparse:
            # The sets carry the factor of four, which the shift's two extra places remove
            scratch.mode, scratch.stride2 = spec.MODE_F2, 0
            acc, wsum = sparse.layer_acc(scratch, x, raw)
            centred = (acc - 4 * desc.zp_in * wsum[:, None, None]) // 4
        else:
            weights = layer.split_weights(scratch, raw)
            acc = layer.conv_acc(scratch, x, weights)
            centred = acc - desc.zp_in * layer.weight_sums(scratch, weights)[:, None, None]
        for channel in range(desc.out_c):
            peak = int(np.abs(centred[channel]).max()) + 1
            bias = int(rng.integers(-peak // 4 - 1, peak // 4 + 2))
            mult = int(rng.integers(1 << 30, (1 << 31) - 1))
            shift = max(0, min(63, int(math.floor(math.log2(peak * mult / 90.0)))))
            if item.get("shift_zero_channel") == channel:
                mult, shift = int(rng.integers(1, 4)), 0
            if channel % 5 == 3:
                mult = -mult
            if item.get("params_by_block") and (channel // spec.LANES) % 2:
                bias, mult, shift = contrast_params(peak, bias, mult, shift)
            record = np.array([bias, mult], dtype="<i4").tobytes() + bytes([shift]) + bytes(7)
            data[channel * 16 : channel * 16 + 16] = record
        return bytes(data)

    def place_spad_tensor(self, desc, last_word=None):
        words = desc.words_per_row(desc.final_w)
        row_pitch = words * 16 + 16 * int(self.rng.integers(0, 2))
        plane_pitch = desc.final_h * row_pitch + 16 * int(self.rng.integers(0, 3))
        size = (desc.ob - 1) * plane_pitch + (desc.final_h - 1) * row_pitch + words * 16
        addr = (SPAD_BYTES - size - 4096) // 256 * 256
        if last_word is not None:
            addr = (int(last_word) + 1) * spec.SPAD_WORD_BYTES - size
        desc.out_addr, desc.out_row_pitch, desc.out_plane_pitch = addr, row_pitch, plane_pitch
        return desc.spad_tensors()["DST"]

    # Scratchpad regions
    def region_pins(self, item):
        """Regions pinned on an earlier layer's regions, and the first word free of every earlier region."""
        pins = {}
        for name, (number, other) in item.get("region_at", {}).items():
            pins[name] = self.earlier_base(int(number), other)
        for name, (number, other) in item.get("region_below", {}).items():
            pins[name] = ("below", self.earlier_base(int(number), other))
        floor = 0
        if item.get("regions_after_layers"):
            for _, earlier, _ in self.layers:
                for region in earlier.filled_regions().values():
                    floor = max(floor, Descriptor.region_extent(region)[1] + 1)
            floor = (floor + 15) // 16 * 16
        return pins, floor

    def earlier_base(self, number, other):
        """First word of an earlier layer's region, or of its resident tensor (SRC or DST)."""
        earlier = self.layers[number][1]
        if other in ("SRC", "DST"):
            return earlier.spad_tensors()[other][0]
        return earlier.filled_regions()[other][0]

    def plan_regions(self, desc, item, reserved, pins=None, floor=0):
        pair = desc.pair_bytes
        if item["blocks"] is not None:
            desc.blocks = int(item["blocks"])
        elif desc.streams and desc.sparse:
            desc.blocks = max(1, min(desc.ib, 2 * (spec.WGT_HALF_BYTES // spec.SPARSE_SET_BYTES), 254))
        elif desc.streams:
            desc.blocks = max(1, min(desc.ib, spec.WGT_HALF_BYTES // pair, 255))
        elif desc.sparse:
            desc.blocks = max(1, min(desc.ob, 32, spec.WGT_HALF_BYTES // (spec.SPARSE_SET_BYTES * desc.input_pairs)))
        elif desc.mode == spec.MODE_DEPTHWISE:
            desc.blocks = max(1, min(desc.ob, 32, spec.WGT_HALF_BYTES // pair))
        else:
            desc.blocks = max(1, min(desc.ob, 32, spec.WGT_HALF_BYTES // (pair * max(desc.ib, 1))))
        if item["band_rows"] is not None:
            candidates = [int(item["band_rows"])]
        else:
            top = min(max(desc.tr, 1), 255)
            candidates = list(range(top, 0, -1))
            if desc.pooled and desc.row_tile_mode:
                candidates = [rows for rows in candidates if rows % 2 == 0] or [2]
        modulo = int(item["row_pitch_mod"])
        for rows in candidates:
            desc.band_rows = rows
            for aligned in (True, False):
                if self.place_regions(
                    desc, reserved, aligned, modulo, pins or {}, floor, item.get("keep_input"), item.get("region_gap", {}),
                    item.get("input_room"),
                ):
                    return
        if item["expect_check"]:
            return
        raise CaseError("the layer's regions do not fit the scratchpad")

    def place_regions(self, desc, reserved, aligned, modulo, pins=None, floor=0, keep=False, gaps=None, room=False):
        shapes = {}
        # Set KEEP where a streaming layer is to keep its input, and leave room for IB planes in each IN region
        desc.keep = int(bool(keep) and desc.streams)
        for name, region in desc.regions(kept=bool(keep or room)).items():
            words = region[5]
            row_pitch = words + ((modulo - words) % 16 if aligned and modulo >= 0 else 0)
            shapes[name] = (row_pitch, region[4] * row_pitch, region[3], region[4], words)
        if not desc.res:
            for name in ("RES0", "RES1"):
                shapes[name] = (0, 0, 1, 1, 1)
        cursor = floor
        bases = {}
        reserved = list(reserved)
        resolved = {}
        for name, base in (pins or {}).items():
            row_pitch, plane_pitch, planes, rows, words = shapes[name]
            if isinstance(base, tuple):
                # End the region's checked extent, min(BLOCKS, IB) planes, just below the earlier region
                checked = min(desc.blocks, desc.ib) if name.startswith("IN") and desc.streams else planes
                base = (base[1] - ((checked - 1) * plane_pitch + (rows - 1) * row_pitch + words)) // 16 * 16
                if base < 0:
                    return False
            resolved[name] = base
            reserved.append((base, base + (planes - 1) * plane_pitch + (rows - 1) * row_pitch + words - 1))
        for name in ("IN0", "IN1", "RES0", "RES1", "OUT0", "OUT1"):
            row_pitch, plane_pitch, planes, rows, words = shapes[name]
            size = (planes - 1) * plane_pitch + (rows - 1) * row_pitch + words
            if not desc.res and name.startswith("RES"):
                bases[name] = 0
                continue
            if name in resolved:
                bases[name] = resolved[name]
                continue
            cursor += int((gaps or {}).get(name, 0))
            while True:
                last = cursor + size - 1
                clash = [span for span in reserved if span[0] <= last and cursor <= span[1]]
                if not clash:
                    break
                cursor = (max(span[1] for span in clash) + 16) // 16 * 16
            bases[name] = cursor
            cursor = (cursor + size + 15) // 16 * 16
        if cursor > spec.SPAD_WORDS:
            return False
        desc.in_base0, desc.in_base1 = bases["IN0"], bases["IN1"]
        desc.res_base0, desc.res_base1 = bases["RES0"], bases["RES1"]
        desc.out_base0, desc.out_base1 = bases["OUT0"], bases["OUT1"]
        desc.in_rp, desc.in_pp = shapes["IN0"][0], shapes["IN0"][1]
        desc.out_rp, desc.out_pp = shapes["OUT0"][0], shapes["OUT0"][1]
        if desc.res:
            desc.res_rp, desc.res_pp = shapes["RES0"][0], shapes["RES0"][1]
        return desc.check() == 0

    # Cycle budget of a wait
    def budget(self, descs):
        """Twice the serial sum of every layer's compute, drain, loads and stores, plus a fixed margin."""
        rd_lat, wr_lat, ready = self.axi[0], self.axi[1], self.axi[2]
        total = 20000 + 400 * (rd_lat + wr_lat)
        for desc in descs:
            if desc.check() == 0:
                total += 2 * layer_cycles(desc, rd_lat, wr_lat, 1.0 / (1.0 - ready / 100.0))
        return int(total)


def row_traffic(addr, size):
    """Beats of one row read alone, and its bursts: one per 512-byte block, one more per 4 KiB page crossed."""
    first = addr // spec.AXI_BEAT_BYTES
    last = (addr + size - 1) // spec.AXI_BEAT_BYTES
    blocks = last // 16 - first // 16 + 1
    pages = (addr + size - 1) // spec.AXI_PAGE_BYTES - addr // spec.AXI_PAGE_BYTES
    return last - first + 1, blocks + pages


def box_traffic(addr, row_pitch, plane_pitch, planes, rows, first_col, last_col, pixel_bytes):
    """Beats and bursts of a box read row by row, rows outside the image (None) skipped."""
    beats = bursts = 0
    for plane in range(planes):
        for row in rows:
            if row is None:
                continue
            row_beats, row_bursts = row_traffic(
                addr + plane * plane_pitch + row * row_pitch + first_col * pixel_bytes,
                (last_col - first_col) * pixel_bytes,
            )
            beats += row_beats
            bursts += row_bursts
    return beats, bursts


def batches(desc):
    """Each batch as (strip, first tile row, tile rows, tiles), following the batch rule."""
    cap = 16 if desc.mode == spec.MODE_F4 else 64
    paired = desc.pooled and desc.row_tile_mode
    found = []
    for strip in range(desc.strips):
        first_col, last_col = desc.strip_tile_columns(strip)
        width = last_col - first_col
        for band_first in range(0, desc.tr, desc.band_rows):
            band_rows = min(desc.band_rows, desc.tr - band_first)
            step = 2 if paired else 1
            if width * step <= cap:
                rows_per_batch = (cap // (width * step)) * step
                segments = [width]
            else:
                rows_per_batch = step
                segment = cap // step
                segments = [min(segment, width - col) for col in range(0, width, segment)]
            for row in range(band_first, band_first + band_rows, rows_per_batch):
                rows = min(rows_per_batch, band_first + band_rows - row)
                for tiles in segments:
                    found.append((strip, row, rows, tiles * rows))
    return found


def weight_sets(desc):
    """Weight sets of a layer, one per pass: each (output block, input block) pair of a batch takes one
    pass, three in F(4x4), four in stride-2 Winograd and nine in direct and depthwise 3x3. A pooled strip
    without a pooled column is skipped."""
    passes = desc.passes
    pairs = desc.ob * desc.weight_units
    count = 0
    for strip, *_ in batches(desc):
        first_col, _ = desc.strip_tile_columns(strip)
        if desc.pooled and desc.final_w <= first_col * desc.tile[0] // 2:
            continue
        count += 1
    return count * pairs * passes


def layer_cycles(desc, rd_lat, wr_lat, stretch):
    """Serial cycles of one layer, with every load read alone and the streaming input once per output block.

    Loads count one burst per row and block, so the sum also holds where rows share bursts or the
    input is kept for the band.
    """
    fp16 = desc.fmt == spec.FMT_FP16
    step = 4 if fp16 else 1
    passes = desc.passes
    pairs = desc.ob * desc.weight_units
    tw, th = desc.tile
    kernel, stride, pad = desc.kernel, desc.stride, desc.padding
    groups = 1 if desc.streams else ceil_div(desc.ob, desc.blocks)
    work = batches(desc)
    pixel = desc.pixel_bytes

    # Compute, with short passes taken as 40 steps, and drain
    compute = sum(pairs * passes * step * max(tiles, 40) for _, _, _, tiles in work)
    drain = desc.tc * desc.tr * desc.ob * (16 if fp16 else 4)

    # Input rows of each batch, or of each band in the resident order
    read_beats = read_bursts = 0
    spans = {}
    for strip, row, rows, _ in work:
        first_col, last_col = desc.strip_tile_columns(strip)
        in_first = first_col * tw * stride - pad
        in_last = min(desc.in_w, (last_col * tw - 1) * stride - pad + kernel)
        if desc.streams:
            key = (strip, row, rows)
        else:
            band = row // desc.band_rows * desc.band_rows
            key = (strip, band, min(desc.band_rows, desc.tr - band))
        if key in spans:
            continue
        top = key[1] * th * stride - pad
        bottom = (key[1] + key[2]) * th * stride - pad + kernel - stride
        image_rows = [y if 0 <= y < desc.in_h else None for y in range(top, bottom)]
        spans[key] = (max(in_first, 0), in_last, image_rows)
    loads = desc.ob if desc.streams else groups
    if not desc.src_spad:
        for first_col, last_col, image_rows in spans.values():
            beats, bursts = box_traffic(
                desc.in_addr, desc.in_row_pitch, desc.in_plane_pitch, desc.ib, image_rows, first_col, last_col, pixel
            )
            read_beats += beats * loads
            read_bursts += bursts * loads

    # Weights and parameters per strip and group, or per batch and output block
    weight_bytes = desc.weight_bytes
    repeats = len(work) if desc.streams else desc.strips
    chunks = len(desc.chunk_units()) if desc.streams else groups
    read_beats += repeats * (weight_bytes // spec.AXI_BEAT_BYTES + 2 * chunks * desc.ob)
    read_bursts += repeats * (weight_bytes // 512 + 2 * chunks * desc.ob)
    read_beats += repeats * desc.ob * 5
    read_bursts += repeats * desc.ob * 2

    # Residual and output rows, once each per strip
    write_beats = write_bursts = 0
    for strip in range(desc.strips):
        first_col, last_col = desc.strip_tile_columns(strip)
        cols = (min(desc.out_w, last_col * tw) - first_col * tw, desc.final_w)
        if desc.res:
            beats, bursts = box_traffic(
                desc.res_addr, desc.res_row_pitch, desc.res_plane_pitch, desc.ob, range(desc.out_h),
                first_col * tw, first_col * tw + cols[0], pixel
            )
            read_beats += beats
            read_bursts += bursts
        write_beats += desc.ob * desc.final_h * (cols[0] * pixel // spec.AXI_BEAT_BYTES + 2)
        write_bursts += desc.ob * desc.final_h * (cols[0] * pixel // 512 + 2)

    reads = read_beats * stretch + read_bursts * (rd_lat + 16) * stretch / 16
    writes = write_beats * stretch + write_bursts * (wr_lat + 16) * stretch / 8
    return compute + drain + reads + writes


def kept_read_most(desc):
    """Most read beats of a streaming layer with KEEP in effect that reads its input from memory.

    The input band is read once per band and strip, each row with two more beats than it spans (a shared
    burst may read a gap of two beats), the residual likewise, and for each batch and output block the
    parameter records and each chunk's weights, with two more beats per load.
    """
    beat = spec.AXI_BEAT_BYTES
    tw, th = desc.tile
    kernel, stride, pad, pixel = desc.kernel, desc.stride, desc.padding, desc.pixel_bytes
    work = batches(desc)
    most = 0

    # Input band and residual band once per band and strip
    bands = sorted({(strip, row // desc.band_rows * desc.band_rows) for strip, row, _, _ in work})
    for strip, band in bands:
        first_col, last_col = desc.strip_tile_columns(strip)
        in_first = max(first_col * tw * stride - pad, 0)
        in_last = min(desc.in_w, (last_col * tw - 1) * stride - pad + kernel)
        rows = min(desc.band_rows, desc.tr - band)
        top = band * th * stride - pad
        bottom = (band + rows) * th * stride - pad + kernel - stride
        for plane in range(desc.ib):
            for y in range(max(top, 0), min(bottom, desc.in_h)):
                addr = desc.in_addr + plane * desc.in_plane_pitch + y * desc.in_row_pitch + in_first * pixel
                most += row_traffic(addr, (in_last - in_first) * pixel)[0] + 2
        if desc.res:
            out_first = first_col * tw
            out_last = min(desc.out_w, last_col * tw)
            for plane in range(desc.ob):
                for y in range(band * th, min((band + rows) * th, desc.out_h)):
                    addr = desc.res_addr + plane * desc.res_plane_pitch + y * desc.res_row_pitch + out_first * pixel
                    most += row_traffic(addr, (out_last - out_first) * pixel)[0] + 2

    # Parameters and weights for each batch and output block
    loads = sum(ceil_div(units * desc.unit_bytes, beat) + 2 for units in desc.chunk_units())
    records = ceil_div(spec.LANES * spec.PAR_RECORD_BYTES, beat) + 2
    most += len(work) * desc.ob * (loads + records)
    return most


class Driver:
    """Software driver: emits script lines and keeps the model in step."""

    def __init__(self, case, block):
        self.case = case
        self.block = block
        self.lines = []

    def comment(self, text):
        self.lines.append(f"# {text}")

    def emit(self, text):
        self.lines.append(text)

    def write(self, addr, data, strobes=0xF):
        slverr = self.block.apb_write(addr, data, strobes)
        if slverr:
            raise CaseError(f"write to {addr:#x} would fail")
        text = f"apb_write {addr:03x} {data & 0xFFFFFFFF:x}"
        self.emit(text if strobes == 0xF else f"{text} {strobes:x}")

    def read(self, addr, show=False):
        value, known, slverr = self.block.apb_read(addr)
        name = spec.REG_NAMES.get(addr, f"{addr:#x}")
        if slverr:
            self.emit(f"apb_read_err {addr:03x}")
            return
        if show:
            self.emit(f"apb_read {addr:03x} 0 0  # {name}: printed, not checked")
            return
        if known == 0:
            raise CaseError(f"{name} is not known at this point of the script")
        value &= known
        if known == 0xFFFFFFFF:
            self.emit(f"apb_read {addr:03x} {value:x}  # {name}")
        else:
            self.emit(f"apb_read {addr:03x} {value:x} {known:x}  # {name}")

    def read_error(self, addr):
        _, _, slverr = self.block.apb_read(addr)
        if not slverr:
            raise CaseError(f"{addr:#x} is mapped")
        self.emit(f"apb_read_err {addr:03x}")

    def wait_irq(self, kind, cycles):
        if kind == "done" and not self.block.irq_done():
            raise CaseError("the done interrupt will not rise")
        if kind == "error" and not self.block.irq_error():
            raise CaseError("the error interrupt will not rise")
        self.emit(f"wait_irq {kind} {cycles}")
        self.block.sync(through_irq=(kind == "done"))

    def wait_idle(self, cycles):
        if self.block.waiting:
            raise CaseError("the engine waits on events and never goes idle")
        self.emit(f"wait_reg {spec.STATUS:03x} 0 {spec.STATUS_BUSY:x} {cycles}")
        self.block.sync()

    def wait_status(self, value, mask, cycles):
        self.emit(f"wait_reg {spec.STATUS:03x} {value:x} {mask:x} {cycles}")

    def idle(self, cycles):
        self.emit(f"idle {cycles}")

    def reset(self, cycles):
        self.emit(f"reset {cycles}")
        self.block.reset()

    def reset_dut_only(self, cycles):
        self.emit(f"reset_dut_only {cycles}")
        self.block.reset()

    def mark(self):
        self.emit("mark_writes")
        self.block.mark_writes()

    def inject_range(self, rw, resp, lo, hi):
        self.emit(f"inject_range {rw} {resp} {lo:x} {hi:x}")
        self.block.inject_range(rw == "wr", resp == "decerr", lo, hi)

    def inject_count(self, rw, resp, count):
        self.emit(f"inject_count {rw} {resp} {count}")
        self.block.inject_count(rw == "wr", resp == "decerr", count)

    def clear_injections(self):
        self.emit("clear_injections")
        self.block.clear_injections()


class Generator:
    def __init__(self, name, data):
        self.case = Case(name, data)
        self.data = data

    def build(self):
        case = self.case
        case.build_layers()
        descs = [desc for _, desc, _ in case.layers]
        after = self.data.get("after_layers", 0)
        queued = len(descs) - after

        # Ring of descriptors
        ring_size = int(self.data.get("ring_size", max(1, math.ceil(math.log2(len(descs) + 1)))))
        start = int(self.data.get("ring_start", 0))
        ring_base = RING_HIGH if self.data.get("ring_high") else RING_LOW
        ring_base += 128 * int(case.rng.integers(0, 64))
        entries = 1 << ring_size
        case.memory.write(ring_base, bytes(128 * entries))
        fresh = bool(self.data.get("fresh_ring"))
        if fresh:
            # Layers after the queued ones go to a second ring, programmed after a reset
            fresh_size = int(self.data.get("fresh_ring_size", max(1, math.ceil(math.log2(after + 1)))))
            fresh_base = RING_HIGH + 128 * int(case.rng.integers(64, 128))
            case.memory.write(fresh_base, bytes(128 << fresh_size))
            self.fresh_base, self.fresh_size = fresh_base, fresh_size
        for number, desc in enumerate(descs):
            item = case.layers[number][0]
            last = number == queued - 1 or number == len(descs) - 1
            if item["irq"] is None:
                desc.irq = int(last)
            if fresh and number >= queued:
                case.memory.write(fresh_base + 128 * (number - queued), desc.pack())
                continue
            slot = (start + number) % entries
            case.memory.write(ring_base + 128 * slot, desc.pack())
        self.ring_base, self.ring_size, self.start = ring_base, ring_size, start
        self.drawn_injections = self.draw_injection() if self.data.get("random_error") else []

        block = Block(case.memory.copy())
        driver = Driver(case, block)
        self.initial = case.memory.copy()
        self.driver = driver
        self.descs = descs
        flow = self.data.get("flow", "run")
        getattr(self, "flow_" + flow)(driver, descs, queued)
        return driver

    def draw_injection(self):
        """One error response on a drawn layer: its fetch, first input or weight beat, or its output."""
        rng = self.case.rng
        number = int(rng.integers(0, len(self.case.layers)))
        desc = self.case.layers[number][1]
        targets = ["fetch", "weights"]
        if not desc.src_spad:
            targets.append("input")
        if not desc.dst_spad:
            targets.append("output")
        target = str(rng.choice(targets))
        resp = str(rng.choice(["slverr", "decerr"]))
        return [{"layer": number, "target": target, "resp": resp}]

    # Common steps
    def header(self, driver):
        driver.comment(f"case {self.case.name}: {self.data.get('description', '')}")
        for number, (item, desc, _) in enumerate(self.case.layers):
            driver.comment(self.describe(number, desc))
        rd_lat, wr_lat, ready, reorder, interleave = self.case.axi
        driver.emit(f"axi_cfg {rd_lat} {wr_lat} {ready} {reorder} {interleave}")
        if self.data.get("mac_steps"):
            driver.comment("tile steps of each layer, to cut the array's busy record at the layer boundaries")
            driver.emit("mac_steps " + " ".join(str(desc.tile_steps()) for _, desc, _ in self.case.layers))
        if self.data.get("weight_sets"):
            driver.comment("weight sets of each layer, one per pass, to cut the weight-set monitor's record")
            driver.emit(
                "wset_layers " + " ".join(str(weight_sets(desc) if desc.check() == 0 else 0) for _, desc, _ in self.case.layers)
            )

    def describe(self, number, desc):
        mode = {v: k for k, v in spec.MODE_NAMES.items()}.get(desc.mode, str(desc.mode))
        act = {v: k for k, v in spec.ACT_NAMES.items()}[desc.act]
        pool = {v: k for k, v in spec.POOL_NAMES.items()}.get(desc.pool, str(desc.pool))
        flags = [
            name
            for name in ("stride2", "pad", "keep", "res", "stream", "src_spad", "dst_spad", "fence", "irq", "sparse")
            if getattr(desc, name)
        ]
        text = (
            f"layer {number}: {mode} {desc.in_w}x{desc.in_h}x{desc.in_c} -> {desc.out_c}, "
            f"out {desc.final_w}x{desc.final_h}, activation {act}, pooling {pool}, "
            f"band rows {desc.band_rows} blocks {desc.blocks}"
        )
        if flags:
            text += ", " + " ".join(flags)
        return text

    def program(self, driver):
        driver.comment("program the ring")
        driver.write(spec.RING_BASE_LO, self.ring_base & 0xFFFFFFFF)
        driver.write(spec.RING_BASE_HI, self.ring_base >> 32)
        driver.write(spec.RING_SIZE, self.ring_size)
        if self.start:
            raise CaseError("a ring start other than 0 needs descriptors queued after a run")
        driver.write(spec.IRQ_ENABLE, spec.IRQ_DONE | spec.IRQ_ERROR | spec.IRQ_ABORT_DONE)
        driver.write(spec.CTRL, spec.CTRL_ENABLE)

    def queue(self, driver, count):
        prod = (self.driver.block.prod + count) & ((1 << self.ring_size) - 1)
        driver.comment(f"queue {count} descriptor(s)")
        driver.write(spec.PROD_IDX, prod)

    def finish_done(self, driver, descs):
        driver.wait_irq("done", self.case.budget(descs))
        driver.comment("registers after the run")
        driver.read(spec.IRQ_STATUS)
        driver.read(spec.CONS_IDX)
        driver.write(spec.IRQ_STATUS, spec.IRQ_DONE)
        driver.wait_idle(20000)
        driver.read(spec.STATUS)
        driver.read(spec.IRQ_STATUS)
        driver.read(spec.CONS_IDX)
        driver.read(spec.ERR_CODE)

    def closing(self, driver, show_counters=False):
        if self.data.get("check_read_beats"):
            # Every descriptor fetch is 4 beats; a layer reads at least its model figure
            valid = [desc for desc in self.descs if desc.check() == 0]
            least = spec.DESC_BYTES // spec.AXI_BEAT_BYTES * len(self.descs)
            least += sum(desc.read_minimum()[1] for desc in valid)
            driver.comment("the layers' least read beats, with the input once per output block where KEEP is clear")
            driver.emit(f"expect_read_beats {least}")
        if self.data.get("check_kept_reads"):
            # Two fetches per descriptor cover a prefetch; every layer must keep its input and read it from memory
            most = 2 * spec.DESC_BYTES // spec.AXI_BEAT_BYTES * len(self.descs)
            for desc in self.descs:
                if not desc.keeps_input() or desc.src_spad or desc.check():
                    raise CaseError("check_kept_reads needs valid layers that keep an input read from memory")
                most += kept_read_most(desc)
            driver.comment("the most read beats with the input once per band, below the input once per output block")
            driver.emit(f"expect_read_beats_most {most}")
        if show_counters:
            driver.comment("a read with mask 0 prints the value without checking it")
            for addr in (spec.CYCLE_LO, spec.CYCLE_HI, spec.MAC_BUSY_LO, spec.MAC_BUSY_HI):
                driver.read(addr, show=True)
            for addr in (spec.STALL_LOAD, spec.STALL_STORE, spec.STALL_AR, spec.STALL_W):
                driver.read(addr, show=True)
        driver.emit("check")
        driver.emit("end")

    # Flows
    def flow_run(self, driver, descs, queued):
        self.header(driver)
        self.program(driver)
        driver.mark()
        self.queue(driver, queued)
        self.finish_done(driver, descs)
        self.closing(driver)

    def flow_measure(self, driver, descs, queued):
        self.header(driver)
        self.program(driver)
        driver.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_CNT_CLEAR)
        driver.mark()
        self.queue(driver, queued)
        self.finish_done(driver, descs)
        self.closing(driver, show_counters=True)

    def flow_registers(self, driver, descs, queued):
        self.header(driver)
        driver.comment("reset values")
        for addr in sorted(spec.REG_NAMES):
            if addr not in spec.WRITE_ONLY:
                driver.read(addr)
        driver.comment("unmapped addresses")
        for addr in (0x034, 0x038, 0x03C, 0x070, 0x100, 0xFFC):
            driver.read_error(addr)
            driver.emit(f"apb_write {addr:03x} ffffffff")
            driver.emit(f"apb_read_err {addr:03x}")
        driver.comment("read-only registers ignore writes")
        for addr in (spec.ID, spec.STATUS, spec.CONS_IDX, spec.EVENT, spec.ERR_CODE, spec.ERR_INDEX):
            driver.write(addr, 0xFFFFFFFF)
            driver.read(addr)
        driver.comment("field widths and clamps")
        driver.write(spec.RING_BASE_LO, 0xFFFFFFFF)
        driver.read(spec.RING_BASE_LO)
        driver.write(spec.RING_BASE_HI, 0xFFFFFFFF)
        driver.read(spec.RING_BASE_HI)
        for size in (15, 13, 12, 5, 0):
            driver.write(spec.RING_SIZE, size)
            driver.read(spec.RING_SIZE)
        driver.write(spec.RING_SIZE, 3)
        driver.write(spec.PROD_IDX, 0xFFFF)
        driver.read(spec.PROD_IDX)
        driver.write(spec.PROD_IDX, 0)
        driver.write(spec.IRQ_ENABLE, 0xFFFFFFFF)
        driver.read(spec.IRQ_ENABLE)
        driver.write(spec.IRQ_ENABLE, 0)
        driver.write(spec.CTRL, 0xFFFFFFF0)
        driver.read(spec.CTRL)
        driver.comment("byte strobes")
        driver.write(spec.RING_BASE_LO, 0x12345680, 0xC)
        driver.read(spec.RING_BASE_LO)
        driver.write(spec.RING_BASE_LO, 0xFFFFFFFF, 0x1)
        driver.read(spec.RING_BASE_LO)
        driver.write(spec.IRQ_ENABLE, 0x7, 0xE)
        driver.read(spec.IRQ_ENABLE)
        driver.write(spec.PROD_IDX, 0x5, 0x2)
        driver.read(spec.PROD_IDX)
        driver.comment("events")
        driver.write(spec.EVENT_SET, 0x1A5)
        driver.read(spec.EVENT)
        driver.write(spec.EVENT_CLR, 0x21)
        driver.read(spec.EVENT)
        driver.write(spec.EVENT_CLR, 0xFF)
        driver.read(spec.EVENT)
        driver.comment("IRQ_STATUS ignores writes of ones while clear")
        driver.write(spec.IRQ_STATUS, 0x7)
        driver.read(spec.IRQ_STATUS)
        driver.comment("ring base writes are ignored while enabled")
        driver.write(spec.RING_BASE_LO, 0)
        driver.write(spec.RING_BASE_HI, 0)
        driver.write(spec.CTRL, spec.CTRL_ENABLE)
        driver.write(spec.RING_BASE_LO, 0x1280)
        driver.write(spec.RING_SIZE, 7)
        driver.read(spec.RING_BASE_LO)
        driver.read(spec.RING_SIZE)
        driver.write(spec.CTRL, 0)
        driver.comment("counters clear while idle")
        driver.write(spec.CTRL, spec.CTRL_CNT_CLEAR)
        for addr in spec.COUNTERS:
            driver.read(addr)
        driver.comment("abort of an idle engine")
        driver.write(spec.IRQ_ENABLE, spec.IRQ_ABORT_DONE)
        driver.write(spec.CTRL, spec.CTRL_ABORT)
        driver.wait_irq("done", 2000)
        driver.read(spec.IRQ_STATUS)
        driver.read(spec.CONS_IDX)
        driver.write(spec.IRQ_STATUS, spec.IRQ_ABORT_DONE)
        driver.read(spec.IRQ_STATUS)
        driver.comment("a layer after the register checks")
        self.program(driver)
        driver.mark()
        self.queue(driver, queued)
        self.finish_done(driver, descs)
        self.closing(driver)

    def flow_events(self, driver, descs, queued):
        self.header(driver)
        self.program(driver)
        driver.write(spec.EVENT_SET, 0x30)
        driver.write(spec.EVENT_CLR, 0x10)
        driver.read(spec.EVENT)
        driver.mark()
        self.queue(driver, queued)
        if not driver.block.waiting:
            raise CaseError("the events case must leave a descriptor waiting")
        driver.comment("a descriptor waits on events that software sets")
        driver.wait_status(spec.STATUS_EVENT_WAIT | spec.STATUS_BUSY, 0x13, self.case.budget(descs))
        cons = driver.block.cons
        driver.emit(f"wait_reg {spec.CONS_IDX:03x} {cons:x} fff {self.case.budget(descs)}")
        driver.block.sync()
        driver.read(spec.CONS_IDX)
        driver.read(spec.EVENT)
        driver.idle(500)
        driver.read(spec.CONS_IDX)
        for wait in self.data["event_writes"]:
            driver.write(spec.EVENT_SET, int(wait))
        self.finish_done(driver, descs)
        driver.read(spec.EVENT)
        self.closing(driver)

    def read_rest_after_reset(self, driver, done):
        if self.data.get("read_all_after_reset"):
            driver.comment("every other register at its reset value")
            for addr in sorted(set(RESET_REGS) - set(done)):
                driver.read(addr)

    def status_at_abort_done(self, driver):
        if self.data.get("status_at_abort_done"):
            driver.comment("the engine is idle when ABORT_DONE is set")
            driver.read(spec.STATUS)

    def flow_invalid_wait(self, driver, descs, queued):
        """An invalid descriptor behind an event wait: no error until software sets the last flag."""
        self.header(driver)
        self.program(driver)
        budget = self.case.budget(descs)
        driver.write(spec.EVENT_SET, int(self.data.get("event_preset", 0)))
        driver.mark()
        self.queue(driver, queued)
        if not driver.block.waiting:
            raise CaseError("the invalid descriptor must wait on events")
        cons = driver.block.cons
        driver.comment("the invalid descriptor waits on an event, and no error is reported")
        driver.wait_status(spec.STATUS_EVENT_WAIT | spec.STATUS_BUSY, 0x13, budget)
        driver.emit(f"wait_reg {spec.CONS_IDX:03x} {cons:x} fff {budget}")
        driver.block.sync()
        driver.idle(500)
        for addr in (spec.STATUS, spec.IRQ_STATUS, spec.CONS_IDX, spec.ERR_CODE, spec.ERR_INDEX, spec.EVENT):
            driver.read(addr)
        driver.emit("expect_irq error 0")
        release = [int(value) for value in self.data["event_writes"]]

        # Set the missing flags, then expect the error with the flags consumed
        driver.comment("software sets the missing flag")
        driver.write(spec.EVENT_SET, release[0])
        driver.wait_irq("error", budget)
        driver.comment("registers at the halt")
        for addr in (spec.STATUS, spec.IRQ_STATUS, spec.CONS_IDX, spec.ERR_CODE, spec.ERR_INDEX, spec.EVENT):
            driver.read(addr)
        driver.read(spec.ERR_ADDR_LO)
        driver.read(spec.ERR_ADDR_HI)
        expected = self.data["expect_error"]
        if (driver.block.err_code, driver.block.err_index) != (int(expected["code"]), int(expected["index"])):
            raise CaseError(f"model records {driver.block.err_code:#x} at {driver.block.err_index}, not {expected}")

        # Resume: the rerun waits for its flags again and fails again once they are set
        driver.comment("clear the error; the rerun waits for the consumed flags again")
        driver.write(spec.IRQ_STATUS, spec.IRQ_ERROR)
        driver.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ERR_CLEAR)
        if not driver.block.waiting:
            raise CaseError("the rerun must wait on events")
        driver.wait_status(spec.STATUS_EVENT_WAIT | spec.STATUS_BUSY, 0x13, budget)
        driver.idle(300)
        for addr in (spec.STATUS, spec.IRQ_STATUS, spec.CONS_IDX, spec.EVENT):
            driver.read(addr)
        driver.emit("expect_irq error 0")
        driver.write(spec.EVENT_SET, release[1])
        driver.wait_irq("error", budget)
        for addr in (spec.STATUS, spec.IRQ_STATUS, spec.CONS_IDX, spec.ERR_CODE, spec.ERR_INDEX, spec.EVENT):
            driver.read(addr)

        # Discard the failing descriptor
        driver.comment("discard the failing descriptor")
        driver.write(spec.IRQ_STATUS, spec.IRQ_ERROR)
        driver.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
        driver.wait_irq("done", 20000)
        for addr in (spec.IRQ_STATUS, spec.CONS_IDX, spec.ERR_CODE, spec.EVENT):
            driver.read(addr)
        driver.wait_idle(20000)
        driver.read(spec.STATUS)
        self.closing(driver)

    def flow_error(self, driver, descs, queued):
        self.header(driver)
        self.program(driver)
        driver.mark()
        for injection in self.data.get("injections", []):
            self.inject(driver, injection)
        for injection in self.drawn_injections:
            driver.comment(f"layer {injection['layer']} gets {injection['resp']} on its {injection['target']}")
            self.inject(driver, injection)
        if "inject_count" in self.data:
            entry = self.data["inject_count"]
            driver.inject_count(entry["rw"], entry["resp"], 1)
        self.queue(driver, queued)
        driver.wait_irq("error", self.case.budget(descs))
        driver.comment("registers at the halt")
        for addr in (spec.STATUS, spec.IRQ_STATUS, spec.CONS_IDX, spec.ERR_CODE, spec.ERR_INDEX):
            driver.read(addr)
        driver.read(spec.ERR_ADDR_LO)
        driver.read(spec.ERR_ADDR_HI)
        expected = self.data.get("expect_error")
        if expected:
            got = (driver.block.err_code, driver.block.err_index)
            if got != (int(expected["code"]), int(expected["index"])):
                raise CaseError(f"model records error {got}, the case expects {expected}")
        if not self.data.get("retry", True):
            driver.comment("discard the failing descriptor")
            driver.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
            driver.wait_irq("done", 20000)
            self.status_at_abort_done(driver)
            driver.read(spec.IRQ_STATUS)
            driver.read(spec.CONS_IDX)
            driver.read(spec.ERR_CODE)
            self.closing(driver)
            return
        driver.comment("clear the error and resume at the failing descriptor")
        driver.clear_injections()
        driver.write(spec.IRQ_STATUS, spec.IRQ_ERROR)
        # Drawn errors can meet younger layers' stores, so only writes after the halt are counted
        if self.data.get("mark_after_halt") or self.drawn_injections:
            driver.mark()
        driver.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ERR_CLEAR)
        self.finish_done(driver, descs)
        driver.read(spec.ERR_INDEX)
        self.closing(driver)

    def inject(self, driver, injection):
        desc = self.descs[int(injection["layer"])]
        target = injection["target"]
        rw = "wr" if target == "output" else "rd"
        if target == "fetch":
            lo = self.ring_base + 128 * ((self.start + int(injection["layer"])) % (1 << self.ring_size))
            hi = lo + 128
        elif target == "input":
            lo = desc.in_addr // 32 * 32
            hi = lo + 1
        elif target == "weights" and "pair" in injection:
            # The first 512-byte block boundary inside the pair block, where a burst of its load must start
            # In a SPARSE layer the pair [ob, j] names the set of output block ob and pair j
            ob, ib = (int(value) for value in injection["pair"])
            start = desc.wgt_addr + (ob * desc.weight_units + ib) * desc.unit_bytes
            lo = (start + 511) // 512 * 512
            hi = lo + 1
            if lo + spec.AXI_BEAT_BYTES > start + desc.unit_bytes:
                raise CaseError("the pair block holds no 512-byte block boundary")
        elif target == "weights":
            lo = desc.wgt_addr // 32 * 32
            hi = lo + 1
        elif target == "output":
            rows = list(
                memimage.tensor_rows(
                    desc.out_addr,
                    desc.out_row_pitch,
                    desc.out_plane_pitch,
                    desc.ob,
                    desc.final_h,
                    desc.final_w,
                    desc.pixel_bytes,
                )
            )
            if "rows" in injection:
                # Only output rows [first, last) of a one-block output are hit
                first, last = (int(value) for value in injection["rows"])
                if desc.ob != 1:
                    raise CaseError("an injection on output rows needs one output block")
                rows = rows[first:last]
            lo = min(addr for addr, _ in rows)
            hi = max(addr + count for addr, count in rows)
        else:
            raise CaseError(f"unknown injection target {target}")
        driver.inject_range(rw, injection["resp"], lo, hi)

    def flow_wrap(self, driver, descs, queued):
        self.header(driver)
        self.program(driver)
        first, second = self.data["batches"]
        # The second batch runs the last slot, then wraps to slot 0 and runs it again
        if len(descs) != 1 << self.ring_size or first + second != len(descs) + 1:
            raise CaseError("the batches must fill the ring and wrap by one slot")
        self.queue(driver, first)
        driver.emit(f"wait_reg {spec.CONS_IDX:03x} {first:x} fff {self.case.budget(descs[:first])}")
        driver.block.sync()
        driver.read(spec.CONS_IDX)
        driver.write(spec.IRQ_STATUS, spec.IRQ_DONE)
        driver.comment("the second batch wraps to the start of the ring")
        driver.mark()
        self.queue(driver, second)
        cons = (first + second) & ((1 << self.ring_size) - 1)
        driver.emit(f"wait_reg {spec.CONS_IDX:03x} {cons:x} fff {self.case.budget(descs)}")
        driver.block.sync()
        driver.read(spec.IRQ_STATUS)
        driver.read(spec.CONS_IDX)
        driver.read(spec.PROD_IDX)
        self.closing(driver)

    def flow_abort(self, driver, descs, queued):
        self.header(driver)
        self.program(driver)
        self.queue(driver, queued)
        driver.idle(int(self.data.get("abort_after", 3000)))
        if "abort_on" in self.data:
            direction, count = self.data["abort_on"]
            driver.emit(f"wait_outstanding {direction} {int(count)} {self.case.budget(descs[:queued])}")
        driver.comment("abort in mid-layer")
        driver.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
        if self.data.get("abort_wait_status"):
            # Wait for ABORT_DONE itself, since DONE may already be high when the layers finished first
            done = spec.IRQ_ABORT_DONE
            driver.emit(f"wait_reg {spec.IRQ_STATUS:03x} {done:x} {done:x} {self.case.budget(descs[:queued])}")
            driver.block.sync()
        else:
            driver.wait_irq("done", self.case.budget(descs[:queued]))
        self.status_at_abort_done(driver)
        driver.read(spec.IRQ_STATUS)
        driver.read(spec.CONS_IDX)
        driver.write(spec.IRQ_STATUS, spec.IRQ_ABORT_DONE | spec.IRQ_DONE)
        driver.wait_idle(20000)
        driver.read(spec.STATUS)
        driver.comment("the next descriptor runs normally")
        driver.mark()
        self.queue(driver, len(descs) - queued)
        self.finish_done(driver, descs[queued:])
        self.closing(driver)

    def flow_reset(self, driver, descs, queued):
        self.header(driver)
        self.program(driver)
        self.queue(driver, queued)
        driver.idle(int(self.data.get("reset_after", 3000)))
        driver.comment("reset in mid-traffic, the memory model alongside; an access in the first cycle after it")
        driver.reset(int(self.data.get("reset_cycles", 4)))
        driver.read(spec.ID)
        for addr in (spec.CTRL, spec.STATUS, spec.CONS_IDX, spec.PROD_IDX, spec.IRQ_STATUS, spec.ERR_CODE):
            driver.read(addr)
        driver.comment("run the layer again from a fresh ring")
        self.program(driver)
        driver.mark()
        self.queue(driver, queued)
        self.finish_done(driver, descs)
        self.closing(driver)

    def flow_reset_fresh(self, driver, descs, queued):
        if not self.data.get("fresh_ring") or queued == len(descs):
            raise CaseError("the fresh-ring reset flow needs fresh_ring and after_layers")
        self.header(driver)
        self.program(driver)
        injections = self.data.get("injections", [])
        for injection in injections:
            self.inject(driver, injection)
        self.queue(driver, queued)
        if injections:
            driver.comment("wait for the error halt")
            driver.wait_irq("error", self.case.budget(descs[:queued]))
            driver.read(spec.ERR_CODE)
        driver.idle(int(self.data.get("reset_after", 3000)))
        if "reset_on" in self.data:
            direction, count = self.data["reset_on"]
            driver.emit(f"wait_outstanding {direction} {int(count)} {self.case.budget(descs[:queued])}")
        if "abort_before_reset" in self.data:
            # Reset while the abort still drains, so a burst of the timed direction must be outstanding
            driver.comment("abort, then reset before the abort has finished")
            driver.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
            driver.idle(int(self.data["abort_before_reset"]))
            if "reset_on" in self.data:
                driver.emit(f"wait_outstanding {self.data['reset_on'][0]} 1 0")
        driver.comment("reset in mid-traffic, the memory model alongside; a write in the first cycle after it")
        driver.reset(int(self.data.get("reset_cycles", 4)))
        driver.write(spec.RING_BASE_LO, self.fresh_base & 0xFFFFFFFF)
        driver.read(spec.RING_BASE_LO)
        for addr in (spec.CTRL, spec.STATUS, spec.CONS_IDX, spec.PROD_IDX, spec.IRQ_STATUS, spec.IRQ_ENABLE):
            driver.read(addr)
        for addr in (spec.ERR_CODE, spec.ERR_INDEX, spec.EVENT, spec.CYCLE_LO, spec.STALL_AR):
            driver.read(addr)
        self.read_rest_after_reset(driver, (spec.RING_BASE_LO, spec.CTRL, spec.STATUS, spec.CONS_IDX, spec.PROD_IDX,
                                            spec.IRQ_STATUS, spec.IRQ_ENABLE, spec.ERR_CODE, spec.ERR_INDEX, spec.EVENT,
                                            spec.CYCLE_LO, spec.STALL_AR))
        if injections:
            driver.clear_injections()
        driver.comment("program a fresh ring elsewhere and run the later layers from it")
        driver.write(spec.RING_BASE_HI, self.fresh_base >> 32)
        driver.write(spec.RING_SIZE, self.fresh_size)
        driver.write(spec.IRQ_ENABLE, spec.IRQ_DONE | spec.IRQ_ERROR | spec.IRQ_ABORT_DONE)
        driver.write(spec.CTRL, spec.CTRL_ENABLE)
        driver.mark()
        count = len(descs) - queued
        driver.comment(f"queue {count} descriptor(s)")
        driver.write(spec.PROD_IDX, count & ((1 << self.fresh_size) - 1))
        self.finish_done(driver, descs[queued:])
        self.closing(driver)

    def flow_abort_reset(self, driver, descs, queued):
        self.header(driver)
        self.program(driver)
        self.queue(driver, queued)
        driver.idle(int(self.data.get("abort_after", 3000)))
        if "abort_on" in self.data:
            direction, count = self.data["abort_on"]
            driver.emit(f"wait_outstanding {direction} {int(count)} {self.case.budget(descs)}")
        driver.comment("abort in mid-layer and wait until it has finished")
        driver.write(spec.CTRL, spec.CTRL_ENABLE | spec.CTRL_ABORT)
        driver.wait_irq("done", self.case.budget(descs))
        driver.read(spec.IRQ_STATUS)
        driver.read(spec.CONS_IDX)
        driver.wait_idle(20000)
        driver.read(spec.STATUS)
        driver.comment("reset the block alone, since nothing is outstanding; an access in the first cycle after it")
        driver.reset_dut_only(int(self.data.get("reset_cycles", 4)))
        driver.read(spec.ID)
        done = (spec.CTRL, spec.STATUS, spec.CONS_IDX, spec.PROD_IDX, spec.IRQ_STATUS, spec.ERR_CODE)
        for addr in done:
            driver.read(addr)
        self.read_rest_after_reset(driver, (spec.ID,) + done)
        driver.comment("run the layer again from a fresh ring")
        self.program(driver)
        driver.mark()
        self.queue(driver, queued)
        self.finish_done(driver, descs)
        self.closing(driver)


# Output files
def write_case(out_dir, name, generator):
    folder = os.path.join(out_dir, name)
    os.makedirs(folder, exist_ok=True)
    driver = generator.driver
    with open(os.path.join(folder, "mem.hex"), "w") as handle:
        for addr, data in generator.initial.lines():
            if any(data):
                handle.write(f"W {addr:x} {bytes(reversed(data)).hex()}\n")
    with open(os.path.join(folder, "script.txt"), "w") as handle:
        handle.write("\n".join(driver.lines) + "\n")
    expected = driver.block.expected_writes()
    with open(os.path.join(folder, "expect.hex"), "w") as handle:
        run = []
        start = None
        for addr in list(expected) + [None]:
            if run and (addr is None or addr != start + len(run) or len(run) == 32):
                handle.write(f"E {start:x} {bytes(run).hex()}\n")
                run = []
            if addr is not None:
                if not run:
                    start = addr
                run.append(expected[addr])
    write_figures(folder, generator)
    return folder, len(expected)


def write_figures(folder, generator):
    """The model's figures of a case: wait budget, and the least bytes and beats that its layers must read."""
    descs = [desc for desc in generator.descs if desc.check() == 0]
    lines = ["# Written by dv/model/gen_case.py from the case's descriptors", f"budget {generator.case.budget(descs)}"]
    total_bytes = total_beats = 0
    for number, desc in enumerate(generator.descs):
        if desc.check():
            continue
        size, beats = desc.read_minimum()
        total_bytes += size
        total_beats += beats
        steps = desc.tile_steps() if desc.fmt == spec.FMT_INT8 else "-"
        order = ("streaming-kept" if desc.keeps_input() else "streaming") if desc.streams else "resident"
        lines.append(f"layer {number} {order} steps {steps} minimum_read_bytes {size} minimum_read_beats {beats}")
        if desc.act == spec.ACT_LEAKY or desc.res:
            # Show that a leaky layer has outputs below zero, so its slope is used
            below = generator.case.layers[number][2]["below_zero"]
            outputs = desc.out_c * desc.out_h * desc.out_w
            act = {value: name for name, value in spec.ACT_NAMES.items()}[desc.act]
            fmt = "fp16" if desc.fmt == spec.FMT_FP16 else "int8"
            lines.append(f"postprocessing {number} {fmt} act {act} below_zero {below} of {outputs} res {desc.res}")
    lines.append(f"minimum_read_bytes {total_bytes}")
    lines.append(f"minimum_read_beats {total_beats}")
    with open(os.path.join(folder, "figures.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


def twin_f2(data):
    """The case with every direct layer in F(2x2), stride-2 layers included, except pooled stride-2 layers,
    which stride-2 Winograd refuses."""
    twin = copy.deepcopy(data)
    for item in twin["layers"]:
        pooled_s2 = item.get("stride2") and item.get("pool", "none") != "none"
        if item.get("mode", "direct") == "direct" and not pooled_s2:
            item["mode"] = "f2"
            item.pop("band_rows", None)
            if "band_rows_f2" in item:
                item["band_rows"] = item.pop("band_rows_f2")
    twin["description"] = data.get("description", "") + " (F(2x2) twin)"
    return twin


def twin_sparse(data, name):
    """The case with every stride-1 INT8 direct or F(2x2) layer with zero_odd_blocks as a SPARSE F(2x2) layer
    whose sets come from its dense kernels. The twin must expect the bytes of the case it comes from."""
    twin = copy.deepcopy(data)
    twin.pop("sparse_twin")
    twin.pop("f2_twin", None)
    twin["twin_of"] = name
    converted = 0
    for item in twin.get("layers", []):
        mode = item.get("mode", "direct")
        dense = item.get("fmt", "int8") == "int8" and not item.get("stride2") and not item.get("sparse")
        if item.get("zero_odd_blocks") and dense and mode in ("direct", "f2"):
            if mode == "direct":
                item.pop("band_rows", None)
                if "band_rows_f2" in item:
                    item["band_rows"] = item.pop("band_rows_f2")
            item.update({"mode": "f2", "sparse": True, "sparse_from_dense": True})
            converted += 1
    if not converted:
        raise CaseError("sparse_twin needs a stride-1 INT8 direct or F(2x2) layer with zero_odd_blocks")
    twin["description"] = data.get("description", "") + " (SPARSE twin)"
    return twin


def cases_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    with open(path) as handle:
        data = json.load(handle)
    yield from cases_of_data(name, data)


def cases_of_data(name, data):
    """A case and its twins."""
    yield name, data
    if data.get("f2_twin"):
        yield name + "_f2", twin_f2(data)
    if data.get("sparse_twin"):
        yield name + "_sparse", twin_sparse(data, name)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="build/cases")
    parser.add_argument("cases", nargs="+")
    opts = parser.parse_args()
    failures = 0
    expected = {}
    for path in opts.cases:
        try:
            cases = list(cases_of(path))
        except CaseError as exc:
            print(f"gen_case: {path}: {exc}", file=sys.stderr)
            failures += 1
            continue
        for name, data in cases:
            try:
                generator = Generator(name, data)
                generator.build()
                folder, count = write_case(opts.out, name, generator)
                expected[name] = generator.driver.block.expected_writes()
                base = data.get("twin_of")
                if base is not None and base not in expected:
                    raise CaseError(f"the SPARSE twin has no bytes of {base} to compare with")
                if base is not None and expected[base] != expected[name]:
                    # The exact check at top level: the sets of the dense kernels must write the dense bytes
                    raise CaseError(f"the SPARSE twin expects other bytes than {base}")
            except (CaseError, ModelError) as exc:
                print(f"gen_case: {name}: {exc}", file=sys.stderr)
                failures += 1
                continue
            print(f"gen_case: {name}: {count} expected bytes in {folder}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
