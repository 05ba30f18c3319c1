#!/usr/bin/env python3
"""Write FP32 operand pairs with numpy's sums and products, and normalize cases
with their exact rounding, for the floating-point library testbench."""
import argparse
import os
import sys

# Keep NumPy's BLAS on one thread. By default it starts a thread for every
# processor in each run, beside the slots that the calling testbench holds.
os.environ["OPENBLAS_NUM_THREADS"] = "1"

import numpy as np  # noqa: E402

# Normalize instances of the testbench: (magnitude width, exponent width)
NORM_SHAPES = [(56, 10), (28, 10), (16, 8), (64, 12)]

SPECIAL_VALUES = [
    0x00000000, 0x00000001, 0x00000002, 0x00000003, 0x007FFFFF, 0x00400000, 0x00400001,
    0x00800000, 0x00800001, 0x00FFFFFF, 0x01000000, 0x33800000, 0x33800001, 0x34000000,
    0x3F000000, 0x3F800000, 0x3F800001, 0x3FFFFFFF, 0x40000000, 0x4B800000, 0x4B800001,
    0x4C000000, 0x5F800000, 0x7E800000, 0x7EFFFFFF, 0x7F000000, 0x7F7FFFFE, 0x7F7FFFFF,
    0x7F800000, 0x7F800001, 0x7FC00000, 0x7FFFFFFF, 0x0C000000, 0x1F800000, 0x20000000,
]


def rne32(sign, mag, exp):
    """Round (-1)^sign * mag * 2^exp to FP32 bits with Python integers."""
    if mag == 0:
        return sign << 31
    top = mag.bit_length() - 1 + exp
    lsb = top - 23 if top >= -126 else -149
    shift = lsb - exp
    if shift <= 0:
        sig = mag << -shift
    else:
        sig = mag >> shift
        rest = mag - (sig << shift)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and sig & 1):
            sig += 1
    if sig == 1 << 24:
        sig >>= 1
        lsb += 1
    if sig < 1 << 23:
        bits = sig
    else:
        biased = lsb + 150
        if biased >= 255:
            bits = 0x7F800000
        else:
            bits = (biased << 23) | (sig - (1 << 23))
    return (sign << 31) | bits


def random_operands(rng, count):
    """Operands from several classes, so specials, ties and extremes are common."""
    kind = rng.integers(0, 8, count)
    raw = rng.integers(0, 1 << 32, count, dtype=np.uint64).astype(np.uint32)
    sign = rng.integers(0, 2, count, dtype=np.uint32) << 31
    exponent = rng.integers(0, 256, count, dtype=np.uint32)
    edge_exponent = rng.choice(np.array([0, 1, 2, 3, 22, 23, 24, 25, 100, 127, 128, 200, 252, 253, 254, 255],
                                        dtype=np.uint32), count)
    fraction = rng.integers(0, 1 << 23, count, dtype=np.uint32)
    short_fraction = fraction & ~((np.uint32(1) << rng.integers(0, 24, count, dtype=np.uint32)) - np.uint32(1))
    special = rng.choice(np.array(SPECIAL_VALUES, dtype=np.uint32), count)
    out = raw.copy()
    out = np.where(kind == 1, sign | (exponent << 23) | fraction, out)
    out = np.where(kind == 2, sign | (edge_exponent << 23) | fraction, out)
    out = np.where(kind == 3, sign | (exponent << 23) | short_fraction, out)
    out = np.where(kind == 4, sign | (edge_exponent << 23) | short_fraction, out)
    out = np.where(kind == 5, sign | special, out)
    out = np.where(kind == 6, sign | (rng.integers(100, 156, count, dtype=np.uint32) << 23) | short_fraction, out)
    out = np.where(kind == 7, sign | (np.minimum(exponent, 40) << 23) | short_fraction, out)
    return out.astype(np.uint32)


def operand_pairs(rng, count):
    specials = np.array(SPECIAL_VALUES + [v | 0x80000000 for v in SPECIAL_VALUES], dtype=np.uint32)
    a_direct = np.repeat(specials, len(specials))
    b_direct = np.tile(specials, len(specials))
    left = max(count - len(a_direct), 0)
    a = random_operands(rng, left)
    b = random_operands(rng, left)

    # Partners near the first operand, for cancellation and ties
    near = rng.integers(0, 4, left)
    offset = rng.integers(-3, 4, left).astype(np.int64)
    shifted = (a.astype(np.int64) + offset) & 0x7FFFFFFF
    b = np.where(near == 0, (shifted | (b.astype(np.int64) & 0x80000000)).astype(np.uint32), b)
    step = rng.integers(0, 30, left, dtype=np.uint32)
    moved = (a & np.uint32(0x807FFFFF)) | (np.clip((a >> 23 & 0xFF).astype(np.int64) - step, 0, 254).astype(np.uint32) << 23)
    b = np.where(near == 1, moved ^ (rng.integers(0, 2, left, dtype=np.uint32) << 31), b)
    a = np.concatenate([a_direct, a])[:count]
    b = np.concatenate([b_direct, b])[:count]
    return a, b


def random_bits(rng, bits):
    value = 0
    for _ in range(0, bits, 32):
        value = (value << 32) | int(rng.integers(0, 1 << 32))
    return value & ((1 << bits) - 1)


def norm_cases(rng, count):
    cases = []
    for index in range(count):
        shape = index % len(NORM_SHAPES)
        width, exp_width = NORM_SHAPES[shape]
        choice = rng.integers(0, 6)
        if choice == 0:
            mag = random_bits(rng, width)
        elif choice == 1:
            bits = int(rng.integers(0, width + 1))
            mag = random_bits(rng, bits)
        elif choice == 2 and width > 25:
            # Ties and near ties: a run of 25 significant bits and then a pattern
            top = int(rng.integers(25, width + 1))
            mag = (int(rng.integers(1 << 24, 1 << 25)) << (top - 25))
            low = top - 25
            if low:
                mag |= [0, 1, (1 << low) - 1][int(rng.integers(0, 3))]
        elif choice == 3:
            mag = (1 << width) - 1 - int(rng.integers(0, 4))
        elif choice == 4:
            mag = 1 << int(rng.integers(0, width))
        else:
            mag = int(rng.integers(1, 1 << min(24, width))) << int(rng.integers(0, max(width - 23, 1)))
        mag &= (1 << width) - 1
        low_exp = -(1 << (exp_width - 1))
        high_exp = (1 << (exp_width - 1)) - 1
        if rng.integers(0, 2):
            exp = int(rng.integers(low_exp, high_exp + 1))
        else:
            # Aim the leading one at the subnormal and overflow boundaries
            target = int(rng.choice([-151, -150, -149, -148, -140, -127, -126, -125, -1, 0, 126, 127, 128, 129]))
            exp = target - max(mag.bit_length() - 1, 0) + int(rng.integers(-1, 2))
            exp = min(max(exp, low_exp), high_exp)
        sign = int(rng.integers(0, 2))
        cases.append((shape, sign, mag, exp, rne32(sign, mag, exp)))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--pairs", type=int, default=1000000)
    parser.add_argument("--norms", type=int, default=200000)
    parser.add_argument("--out", required=True)
    opts = parser.parse_args()
    rng = np.random.default_rng(opts.seed)

    print(f"fp_vectors: seed {opts.seed}, {opts.pairs} pairs, {opts.norms} normalize cases", flush=True)
    a, b = operand_pairs(rng, opts.pairs)
    with np.errstate(all="ignore"):
        fa = a.view(np.float32)
        fb = b.view(np.float32)
        total = (fa + fb).view(np.uint32)
        product = (fa * fb).view(np.uint32)
        narrowed = fa.astype(np.float16).view(np.uint16)
        halves = np.arange(1 << 16, dtype=np.uint32).astype(np.uint16)
        widened = halves.view(np.float16).astype(np.float32).view(np.uint32)
    norms = norm_cases(rng, opts.norms)

    with open(opts.out, "w") as handle:
        handle.write(f"{len(a)} {len(norms)}\n")
        handle.write("".join(f"{x:08x} {y:08x} {s:08x} {p:08x} {h:04x}\n" for x, y, s, p, h in
                             zip(a.tolist(), b.tolist(), total.tolist(), product.tolist(),
                                 narrowed.tolist())))
        handle.write("".join(f"{shape} {sign} {mag:016x} {exp} {result:08x}\n"
                             for shape, sign, mag, exp, result in norms))
        handle.write("".join(f"{w:08x}\n" for w in widened.tolist()))
    print(f"fp_vectors: wrote {opts.out}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
