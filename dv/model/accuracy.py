#!/usr/bin/env python3
"""FP16 Winograd accuracy against a float64 direct convolution of the same FP16 operands."""
import argparse
import json
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fp_layer  # noqa: E402
import gen_case  # noqa: E402
import spec  # noqa: E402
from descriptor import Descriptor  # noqa: E402

# Targets of the requirements: largest error over the sum of absolute products
TARGETS = {"f2": 2.0**-9, "f4": 2.0**-7, "f2s2": 2.0**-9}
CHANNELS = (1, 3, 8, 64)

# Mode and STRIDE2 of each row (f2s2 is stride-2 Winograd)
MODES = {"f2": (spec.MODE_F2, 0), "f4": (spec.MODE_F4, 0), "f2s2": (spec.MODE_F2, 1)}

# Model runs: more and larger layers
MODEL_SIZE = 32
MODEL_SEEDS = 6
MODEL_OUT_C = 16

# Top-level runs: small layers
RTL_SIZE = 12
RTL_OUT_C = 8


def direct_reference(x, w, pad, stride=1):
    """Float64 direct convolution and the sum of absolute products, [OUT_C, OUT_H, OUT_W] each."""
    padded = np.pad(x, ((0, 0), (pad, pad), (pad, pad)))
    height, width = padded.shape[1] - 2, padded.shape[2] - 2
    total = np.zeros((w.shape[0], height, width))
    magnitude = np.zeros_like(total)
    for ky in range(3):
        for kx in range(3):
            window = padded[:, ky : ky + height, kx : kx + width]
            total += np.tensordot(w[:, :, ky, kx], window, axes=([1], [0]))
            magnitude += np.tensordot(np.abs(w[:, :, ky, kx]), np.abs(window), axes=([1], [0]))
    return total[:, ::stride, ::stride], magnitude[:, ::stride, ::stride]


def worst_ratio(out16, x16, w16, pad, stride=1):
    """Largest |output - reference| / sum |x * w| over the outputs of a layer."""
    x = x16.view(np.float16).astype(np.float64)
    w = w16.view(np.float16).astype(np.float64)
    reference, magnitude = direct_reference(x, w, pad, stride)
    if reference.shape != out16.shape:
        raise ValueError(f"a layer gave {out16.shape} outputs against {reference.shape} in the reference")
    got = out16.view(np.float16).astype(np.float64)
    if not np.all(np.isfinite(got)):
        raise ValueError("a layer of finite inputs gave a non-finite output")
    return float(np.max(np.abs(got - reference) / magnitude)), got.size


def weight_bytes(desc, w16):
    taps = 9
    full = np.zeros((desc.ob * 8, desc.ib * 8, taps), dtype=np.uint16)
    full[: desc.out_c, : desc.in_c] = w16.reshape(desc.out_c, desc.in_c, taps)
    return full.reshape(desc.ob, 8, desc.ib, 8, taps).transpose(0, 2, 1, 3, 4).astype("<u2").tobytes()


def unit_params(count):
    return (np.float32(0.0).tobytes() + np.float32(1.0).tobytes() + bytes(8)) * count


def model_figures():
    """Worst ratio per (mode, channels) on random layers through the model."""
    figures = {}
    for name, (mode, stride2) in MODES.items():
        for channels in CHANNELS:
            worst, outputs = 0.0, 0
            for seed in range(MODEL_SEEDS):
                rng = np.random.default_rng(1000 * channels + 10 * mode + 5 * stride2 + seed)
                desc = Descriptor(mode=mode, fmt=1, stride2=stride2, in_w=MODEL_SIZE, in_h=MODEL_SIZE, in_c=channels, pad=1)
                desc.out_c = MODEL_OUT_C
                x16 = rng.uniform(-1, 1, size=(desc.ib * 8, MODEL_SIZE, MODEL_SIZE)).astype(np.float16).view(np.uint16)
                w16 = rng.uniform(-1, 1, size=(MODEL_OUT_C, channels, 3, 3)).astype(np.float16).view(np.uint16)
                out = fp_layer.run_fp16(desc, x16, weight_bytes(desc, w16), unit_params(desc.ob * 8))
                ratio, count = worst_ratio(out[:MODEL_OUT_C], x16[:channels], w16, 1, desc.stride)
                worst = max(worst, ratio)
                outputs += count
            figures[name, channels] = (worst, outputs)
            text = f"{describe(worst)} over {outputs} outputs"
            print(f"accuracy: model {name} {channels:2d} channels: {text}", flush=True)
    return figures


# Top-level cases
def case_name(name, channels):
    return f"accuracy_{name}_c{channels}"


def case_data(name, channels):
    mode, stride2 = MODES[name]
    layer = {
        "fmt": "fp16",
        "mode": "f4" if mode == spec.MODE_F4 else "f2",
        "stride2": stride2,
        "in": [RTL_SIZE, RTL_SIZE, channels],
        "out_c": RTL_OUT_C,
        "pad": 1,
        "fp_input": 1.0,
        "fp_weight": 1.0,
        "fp_params": [[0.0, 1.0]],
    }
    return {
        "description": f"uniform random FP16 {name} layer with {channels} input channels for the accuracy figure",
        "seed": 900 + channels + 100 * mode + 50 * stride2,
        "axi": [27, 8, 20, 1, 1],
        "layers": [layer],
    }


def write_cases(out_dir):
    cases = os.path.join(out_dir, "cases")
    os.makedirs(cases, exist_ok=True)
    rows = []
    for name in MODES:
        for channels in CHANNELS:
            label = case_name(name, channels)
            generator = gen_case.Generator(label, case_data(name, channels))
            generator.build()
            folder, count = gen_case.write_case(cases, label, generator)
            print(f"accuracy: {label}: {count} expected bytes in {folder}", flush=True)
            rows.append(f"{label} | dv/tb/tb_top.f | tb_top | pnp_top | 1 | +case={folder}")
    with open(os.path.join(out_dir, "accuracy.list"), "w") as handle:
        handle.write("\n".join(rows) + "\n")


def read_expect(folder):
    expected = {}
    with open(os.path.join(folder, "expect.hex")) as handle:
        for line in handle:
            _, addr, data = line.split()
            for offset, value in enumerate(bytes.fromhex(data)):
                expected[int(addr, 16) + offset] = value
    return expected


def run_passed(log):
    if not os.path.exists(log):
        return False
    text = open(log, errors="replace").read()
    return "TEST PASSED" in text and not any(mark in text for mark in ("TEST FAILED", "ERROR", "FATAL"))


def rtl_figures(out_dir):
    """Worst ratio per (mode, channels) from the output bytes of passing top-level runs.

    The testbench compares every output byte with expect.hex and passes only when all are equal, so the
    bytes of a passing run are the design's own output.
    """
    figures, missing = {}, []
    for name in MODES:
        for channels in CHANNELS:
            label = case_name(name, channels)
            folder = os.path.join(out_dir, "cases", label)
            if not run_passed(os.path.join(out_dir, "test", label + ".s1.log")):
                missing.append(label)
                print(f"accuracy: rtl {name} {channels:2d} channels: the top-level run did not pass", flush=True)
                continue
            generator = gen_case.Generator(label, case_data(name, channels))
            generator.build()
            _, desc, arrays = generator.case.layers[0]
            expected = read_expect(folder)
            out = np.zeros((desc.out_c, desc.out_h, desc.out_w), dtype=np.uint16)
            for o in range(desc.out_c):
                for y in range(desc.out_h):
                    for x in range(desc.out_w):
                        addr = desc.out_addr + (o // 8) * desc.out_plane_pitch + y * desc.out_row_pitch
                        addr += x * 16 + (o % 8) * 2
                        out[o, y, x] = expected[addr] | (expected[addr + 1] << 8)
            raw = generator.initial.read(desc.wgt_addr, desc.ob * desc.ib * desc.pair_bytes)
            w16 = fp_layer.split_weights(desc, raw)
            ratio, count = worst_ratio(out, arrays["x"][: desc.in_c], w16, desc.padding, desc.stride)
            figures[name, channels] = (ratio, count)
            print(f"accuracy: rtl {name} {channels:2d} channels: {describe(ratio)} over {count} outputs", flush=True)
    return figures, missing


def describe(ratio):
    return f"2^{math.log2(ratio):.2f}" if ratio > 0 else "0"


def report(model, rtl, missing):
    print(f"{'tile':6} {'channels':>8} {'model':>10} {'top level':>10} {'target':>8}")
    failed = bool(missing)
    for name in MODES:
        for channels in CHANNELS:
            target = TARGETS[name]
            model_ratio = model[name, channels][0]
            rtl_ratio = rtl.get((name, channels), (None,))[0]
            rtl_text = describe(rtl_ratio) if rtl_ratio is not None else "no run"
            if case_name(name, channels) in missing:
                rtl_text = "failed"
            print(f"{name:6} {channels:8d} {describe(model_ratio):>10} {rtl_text:>10} {describe(target):>8}")
            if model_ratio >= target or (rtl_ratio is not None and rtl_ratio >= target):
                failed = True
    if missing:
        print(f"accuracy: FAILED: {len(missing)} top-level runs did not pass: {' '.join(missing)}")
    if failed:
        print("accuracy: FAILED")
        return 1
    print("accuracy: every target met")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=["cases", "report", "model"])
    parser.add_argument("--dir", default="build/accuracy")
    opts = parser.parse_args()
    if opts.step == "cases":
        write_cases(opts.dir)
        return 0
    model = model_figures()
    if opts.step == "model":
        return report(model, {}, [])
    rtl, missing = rtl_figures(opts.dir)
    return report(model, rtl, missing)


if __name__ == "__main__":
    sys.exit(main())
