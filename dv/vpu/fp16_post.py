#!/usr/bin/env python3
"""FP16 post-processing reference for the post-processing testbench.

Reads one job (settings, per-channel bias and scale, and every drained pixel
with its residual) and writes the FP16 output pixels, pooled where asked. The
arithmetic is numpy float32 and float16, one rounding per step of the
specification's FP16 post-processing.
"""
import os
import sys

# Keep NumPy's BLAS on one thread. By default it starts a thread for every
# processor in each run, beside the slots that the calling testbench holds.
os.environ["OPENBLAS_NUM_THREADS"] = "1"

import numpy as np  # noqa: E402

ACT_NONE, ACT_RELU, ACT_RELU6, ACT_LEAKY = range(4)
POOL_NONE, POOL_MAX, POOL_AVG = range(3)
FP16_QNAN = 0x7E00


def f32(bits):
    return np.array(bits, dtype=np.uint32).view(np.float32)


def to_fp16_bits(values):
    """RNE16 of float32 values; every NaN becomes the canonical one."""
    halves = values.astype(np.float16).view(np.uint16).astype(np.uint32)
    return np.where(np.isnan(values), FP16_QNAN, halves)


def post(y_bits, r_bits, bias, scale, act, res_en, leaky, res_scale, keep):
    """Steps 1 to 5 for one pixel's eight channels."""
    t = f32(y_bits) + bias
    t = t * scale
    if res_en:
        r = np.array(r_bits, dtype=np.uint16).view(np.float16).astype(np.float32)
        t = t + r * res_scale
    if act in (ACT_RELU, ACT_RELU6):
        t = np.where((t > 0) | np.isnan(t), t, np.float32(0.0))
        if act == ACT_RELU6:
            t = np.where(t > np.float32(6.0), np.float32(6.0), t)
    elif act == ACT_LEAKY:
        t = np.where(t < 0, t * leaky, t)
    out = to_fp16_bits(t.astype(np.float32))
    return np.where(keep, out, 0)


def order_key(bits):
    """Integer key of FP16 bits, increasing with the value, -0 below +0."""
    return bits ^ 0xFFFF if bits & 0x8000 else bits | 0x8000


def is_nan16(bits):
    return (bits & 0x7C00) == 0x7C00 and (bits & 0x3FF) != 0


def pool_max(values):
    if any(is_nan16(v) for v in values):
        return FP16_QNAN
    return max(values, key=order_key)


def pool_avg(values):
    a, b, c, d = (np.array([v], dtype=np.uint16).view(np.float16).astype(np.float32) for v in values)
    total = ((a + b) + (c + d)) * np.float32(0.25)
    return int(to_fp16_bits(total.astype(np.float32))[0])


def main():
    source, target = sys.argv[1], sys.argv[2]
    with open(source) as handle:
        lines = [line.split() for line in handle if line.strip()]
    act, pool, res_en = (int(v) for v in lines[0][:3])
    leaky, res_scale = (f32(int(v, 16)) for v in lines[0][3:5])
    out_mask = int(lines[0][5], 16)
    bias = f32([int(v, 16) for v in lines[1]])
    scale = f32([int(v, 16) for v in lines[2]])
    keep = np.array([(out_mask >> lane) & 1 for lane in range(8)], dtype=bool)

    pixels = {}
    with np.errstate(all="ignore"):
        for fields in lines[3:]:
            x, y = int(fields[0]), int(fields[1])
            y_bits = [int(v, 16) for v in fields[2:10]]
            r_bits = [int(v, 16) for v in fields[10:18]]
            pixels[(x, y)] = [int(v) for v in post(y_bits, r_bits, bias, scale, act, res_en, leaky,
                                                   res_scale, keep)]

        out = []
        if pool == POOL_NONE:
            out = [(x, y, values) for (x, y), values in pixels.items()]
        else:
            for (x, y) in pixels:
                if x % 2 or y % 2:
                    continue
                window = [pixels[(x, y)], pixels[(x + 1, y)], pixels[(x, y + 1)], pixels[(x + 1, y + 1)]]
                lanes = []
                for lane in range(8):
                    values = [w[lane] for w in window]
                    lanes.append(pool_max(values) if pool == POOL_MAX else pool_avg(values))
                out.append((x // 2, y // 2, lanes))

    with open(target, "w") as handle:
        for x, y, values in out:
            handle.write(f"{x} {y} " + " ".join(f"{v:04x}" for v in values) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
