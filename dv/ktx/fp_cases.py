#!/usr/bin/env python3
"""FP16 kernel transform cases with exact expected sets."""
import argparse
import os
import random
from fractions import Fraction

MODE_DIRECT, MODE_WINO2, MODE_WINO4, MODE_DW, MODE_CONV1, MODE_MATMUL = range(6)
MODE_NAMES = {MODE_DIRECT: "direct", MODE_WINO2: "F(2x2)", MODE_WINO4: "F(4x4)",
              MODE_DW: "depthwise", MODE_CONV1: "1x1", MODE_MATMUL: "matmul"}
LANES = 8
GROUPS = 16
HALF_WORDS = 4096
WORD_BYTES = 32
BUFFER_WORDS = 2 * HALF_WORDS
QNAN32 = 0x7FC00000
MAGIC = 0x4B545846


def fp16_decode(bits):
    """Return ('nan', sign), ('inf', sign) or ('fin', sign, magnitude)."""
    sign = bits >> 15 & 1
    exponent = bits >> 10 & 0x1F
    fraction = bits & 0x3FF
    if exponent == 0x1F:
        return ("nan" if fraction else "inf", sign)
    if exponent == 0:
        magnitude = Fraction(fraction, 1 << 24)
    else:
        magnitude = Fraction(1024 + fraction) * Fraction(2) ** (exponent - 25)
    return ("fin", sign, magnitude)


def fp32_value(bits):
    exponent = bits >> 23 & 0xFF
    fraction = bits & 0x7FFFFF
    assert exponent not in (0, 0xFF)
    value = Fraction((1 << 23) | fraction) * Fraction(2) ** (exponent - 150)
    return -value if bits >> 31 else value


def round_fp32(value):
    """Round a nonzero exact value to FP32 bits, nearest even, with subnormals and overflow."""
    sign = 1 if value < 0 else 0
    magnitude = -value if sign else value
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    assert Fraction(2) ** exponent <= magnitude < Fraction(2) ** (exponent + 1)
    quantum_exp = max(exponent, -126) - 23
    scaled = magnitude / Fraction(2) ** quantum_exp
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2 == 1):
        whole += 1
    if whole == 0:
        return sign << 31
    if whole >= 1 << 24:
        whole >>= 1
        quantum_exp += 1
    if whole < 1 << 23:
        return sign << 31 | whole
    biased = quantum_exp + 23 + 127
    if biased >= 0xFF:
        return sign << 31 | 0x7F800000
    return sign << 31 | biased << 23 | (whole - (1 << 23))


C6 = fp32_value(0x3E2AAAAB)
C12 = fp32_value(0x3DAAAAAB)
C24 = fp32_value(0x3D2AAAAB)
HALF = Fraction(1, 2)
G2 = [[1, 0, 0], [HALF, HALF, HALF], [HALF, -HALF, HALF], [0, 0, 1]]
G4 = [[Fraction(1, 4), 0, 0], [-C6, -C6, -C6], [-C6, C6, -C6], [C24, C12, C6], [C24, -C12, C6],
      [0, 0, 1]]
# F(3x3,2x2) of the stride-2 phases
G2P = [[1, 0], [HALF, HALF], [HALF, -HALF], [0, 1]]
FP16_POS_ZERO = 0x0000


def exact_sum(terms):
    """FP32 of a list of (coefficient, fp16 bits): the exact sum in fractions, rounded once."""
    nan = False
    pos_inf = neg_inf = False
    all_zero = True
    all_neg = True
    total = Fraction(0)
    for coefficient, bits in terms:
        if coefficient == 0:
            continue
        decoded = fp16_decode(bits)
        term_neg = (coefficient < 0) != (decoded[1] == 1)
        if decoded[0] == "nan":
            nan = True
            all_zero = False
        elif decoded[0] == "inf":
            all_zero = False
            if term_neg:
                neg_inf = True
            else:
                pos_inf = True
        else:
            if decoded[2] != 0:
                all_zero = False
            all_neg = all_neg and term_neg
            total += coefficient * (-decoded[2] if decoded[1] else decoded[2])
    if nan or (pos_inf and neg_inf):
        return QNAN32
    if pos_inf or neg_inf:
        return 0xFF800000 if neg_inf else 0x7F800000
    if all_zero:
        return 0x80000000 if all_neg else 0
    if total == 0:
        return 0
    return round_fp32(total)


def transform(matrix, kernel, row, col):
    terms = []
    for k in range(3):
        for l in range(3):
            terms.append((matrix[row][k] * matrix[col][l], kernel[k * 3 + l]))
    return exact_sum(terms)


def phase_transform(kernel, phase, row, col):
    """U[row][col] of the phase's 2x2 sub-kernel; taps beyond the 3x3 kernel are +0."""
    p, q = phase >> 1, phase & 1
    terms = []
    for a in range(2):
        for b in range(2):
            ky, kx = 2 * a + p, 2 * b + q
            bits = kernel[ky * 3 + kx] if ky <= 2 and kx <= 2 else FP16_POS_ZERO
            terms.append((G2P[row][a] * G2P[col][b], bits))
    return exact_sum(terms)


def kernel_values(block, mode, o, i):
    """The nine FP16 taps of kernel (o, i) from the block's little-endian bytes."""
    def value(index):
        return block[2 * index] | block[2 * index + 1] << 8
    if mode in (MODE_DIRECT, MODE_WINO2, MODE_WINO4):
        return [value((o * LANES + i) * 9 + t) for t in range(9)]
    if mode == MODE_DW:
        return [value(o * 9 + t) for t in range(9)]
    return [value(o * LANES + i)] + [0] * 8


def expected_set(block, mode, tap, rnd, in_mask, stride2=False):
    """Return the list of groups written, each 64 FP32 words in (o, i) order."""
    groups = []
    if stride2:
        positions = [(g // 4, g % 4) for g in range(16)]
        matrix = None
    elif mode == MODE_WINO2:
        positions = [(g // 4, g % 4) for g in range(16)]
        matrix = G2
    elif mode == MODE_WINO4:
        positions = [(p // 6, p % 6) for p in range(16 * rnd, min(16 * rnd + 16, 36))]
        matrix = G4
    else:
        positions = [None]
        matrix = None
    for position in positions:
        words = []
        for o in range(LANES):
            for i in range(LANES):
                kernel = kernel_values(block, mode, o, i)
                if not in_mask >> i & 1 or (mode == MODE_DW and o != i):
                    words.append(0)
                elif position is None:
                    t = 0 if mode in (MODE_CONV1, MODE_MATMUL) else tap
                    words.append(exact_sum([(1, kernel[t])]))
                elif stride2:
                    words.append(phase_transform(kernel, rnd, position[0], position[1]))
                else:
                    words.append(transform(matrix, kernel, position[0], position[1]))
        groups.append(words)
    return groups


def random_fp16(rng, style):
    sign = rng.getrandbits(1) << 15
    pick = rng.random()
    if style == "wide":
        if pick < 0.04:
            return sign | 0x7C00
        if pick < 0.07:
            return sign | 0x7C00 | rng.randrange(1, 1024)
        if pick < 0.15:
            return sign
        if pick < 0.30:
            return sign | rng.randrange(1, 1024)
        if pick < 0.40:
            return sign | 0x7BFF
        return sign | rng.randrange(0x0400, 0x7C00)
    if style == "finite":
        if pick < 0.1:
            return sign | rng.randrange(1, 1024)
        if pick < 0.2:
            return sign | 0x7BFF
        return sign | rng.randrange(0x0400, 0x7C00)
    if style == "narrow":
        return sign | rng.randrange(0x3000, 0x4800)
    if style == "zeros":
        return sign
    return sign | rng.randrange(0, 0x10000) & 0x7FFF


def directed_kernel(rng, kind):
    """Kernels aimed at one rule: extremes, ties, cancellation, zero signs and specials."""
    if kind == "max_signed":
        signs = [rng.getrandbits(1) for _ in range(3)]
        return [(signs[k] ^ signs[l] ^ (l == 1 and k == 1)) << 15 | 0x7BFF
                for k in range(3) for l in range(3)]
    if kind == "max_all":
        return [0x7BFF] * 9
    if kind == "min_sub":
        return [rng.getrandbits(1) << 15 | 0x0001 for _ in range(9)]
    if kind == "tie":
        # 2048 + 2^-13 lies halfway between two FP32 values; 2^-24 tips it up
        kernel = [0] * 9
        kernel[0] = 0x6800
        kernel[4] = 0x0800
        if rng.getrandbits(1):
            kernel[8] = 0x0001
        return kernel
    if kind == "cancel":
        value = rng.randrange(0x0400, 0x7C00)
        kernel = [value, value ^ 0x8000, 0, value ^ 0x8000, value, 0, 0, 0, 0]
        rng.shuffle(kernel)
        return kernel
    if kind == "zero_signs":
        return [rng.getrandbits(1) << 15 for _ in range(9)]
    if kind == "neg_zeros":
        return [0x8000] * 9
    if kind == "corner_nan":
        kernel = [rng.randrange(0x3000, 0x4800) for _ in range(9)]
        kernel[rng.choice([0, 2, 6, 8])] = 0x7E00
        return kernel
    if kind == "two_inf":
        kernel = [rng.randrange(0x3000, 0x4800) for _ in range(9)]
        first, second = rng.sample(range(9), 2)
        kernel[first] = 0x7C00
        kernel[second] = 0xFC00
        return kernel
    if kind == "one_inf":
        kernel = [rng.getrandbits(1) << 15 for _ in range(9)]
        kernel[rng.randrange(9)] = rng.getrandbits(1) << 15 | 0x7C00
        return kernel
    if kind == "one_nan":
        kernel = [rng.randrange(0x3000, 0x4800) | rng.getrandbits(1) << 15 for _ in range(9)]
        kernel[rng.randrange(9)] = rng.getrandbits(1) << 15 | 0x7C00 | rng.randrange(1, 1024)
        return kernel
    if kind == "sub_zeros":
        return [rng.getrandbits(1) << 15 | rng.choice([0, 0, rng.randrange(1, 1024)])
                for _ in range(9)]
    raise ValueError(kind)


DIRECTED = ["max_signed", "max_all", "min_sub", "tie", "cancel", "zero_signs", "neg_zeros",
            "corner_nan", "two_inf", "one_inf"]
# Stride-2 phases read only some taps, so a special value or a zero sign at one tap
# must reach exactly the phases that hold it
PHASE_DIRECTED = DIRECTED + ["one_nan", "one_nan", "one_inf", "neg_zeros", "zero_signs",
                             "sub_zeros", "min_sub"]


def make_block(rng, mode, stride2=False):
    """FP16 pair block bytes for a mode, each kernel random or directed."""
    style = rng.choice(["wide", "finite", "narrow", "bits"])
    if mode in (MODE_DIRECT, MODE_WINO2, MODE_WINO4):
        values = []
        for _ in range(64):
            if stride2 and rng.random() < 0.5:
                values += directed_kernel(rng, rng.choice(PHASE_DIRECTED))
            elif rng.random() < 0.3:
                values += directed_kernel(rng, rng.choice(DIRECTED))
            else:
                values += [random_fp16(rng, style) for _ in range(9)]
        count = 576
    elif mode == MODE_DW:
        values = [random_fp16(rng, style) for _ in range(72)] + [0] * 8
        count = 80
    else:
        values = [random_fp16(rng, style) for _ in range(64)]
        count = 64
    block = bytearray()
    for value in values[:count]:
        block += bytes([value & 0xFF, value >> 8])
    return block


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--accumulations", type=int, default=24)
    parser.add_argument("--phase-accumulations", type=int, default=6)
    opts = parser.parse_args()
    rng = random.Random(opts.seed)

    image = bytearray(rng.getrandbits(8) for _ in range(BUFFER_WORDS * WORD_BYTES))
    next_word = [rng.randrange(64), rng.randrange(64)]
    passes = []
    modes = [MODE_WINO4, MODE_WINO4, MODE_WINO2, MODE_DIRECT, MODE_DW, MODE_CONV1, MODE_MATMUL]
    # The stride-2 accumulations follow the others, from their own generator, so the
    # other cases of a seed stay as they were
    phase_rng = random.Random(f"phases-{opts.seed}")
    for number in range(opts.accumulations + opts.phase_accumulations):
        stride2 = number >= opts.accumulations
        if stride2:
            rng = phase_rng
            mode = MODE_WINO2
        else:
            mode = modes[number % len(modes)] if number < len(modes) else rng.choice(modes)
        in_mask = 0xFF if rng.random() < 0.6 else rng.randrange(256)
        blocks = 1 + rng.randrange(2)
        plan = []
        for _ in range(blocks):
            block = make_block(rng, mode, stride2)
            words = (len(block) + WORD_BYTES - 1) // WORD_BYTES
            half = rng.getrandbits(1)
            word = next_word[half]
            if word + words + 2 > HALF_WORDS:
                word = HALF_WORDS - 3
            next_word[half] = (word + words + rng.randrange(4)) % HALF_WORDS
            for offset, byte in enumerate(block):
                address = half * HALF_WORDS + (word + offset // WORD_BYTES) % HALF_WORDS
                image[address * WORD_BYTES + offset % WORD_BYTES] = byte
            if stride2:
                subs = [(0, phase) for phase in range(4)]
            elif mode == MODE_WINO4:
                subs = [(0, r) for r in range(3)]
            elif mode in (MODE_DIRECT, MODE_DW):
                subs = [(t, 0) for t in rng.sample(range(9), 3)]
            else:
                subs = [(rng.randrange(16), 0)]
            for tap, rnd in subs:
                plan.append((mode, half, word, tap, rnd, in_mask, bytes(block)))
        for index, (mode, half, word, tap, rnd, in_mask, block) in enumerate(plan):
            flags = (index == 0) | (index == len(plan) - 1) << 1 | stride2 << 2
            passes.append((mode, half, word, tap, rnd, in_mask, flags,
                           expected_set(block, mode, tap, rnd, in_mask, stride2)))

    os.makedirs(os.path.dirname(os.path.abspath(opts.out)), exist_ok=True)
    with open(opts.out, "w") as handle:
        handle.write(f"// Generated by dv/ktx/fp_cases.py --seed {opts.seed}\n")
        handle.write(f"{MAGIC:08x}\n{len(passes):08x}\n")
        for address in range(BUFFER_WORDS * WORD_BYTES // 4):
            word = int.from_bytes(image[4 * address:4 * address + 4], "little")
            handle.write(f"{word:08x}\n")
        for mode, half, word, tap, rnd, in_mask, flags, groups in passes:
            for field in (mode, half, word, tap, rnd, in_mask, flags, len(groups)):
                handle.write(f"{field:08x}\n")
            for group in groups:
                handle.write("".join(f"{value:08x}\n" for value in group))
    counts = {}
    for entry in passes:
        name = "stride-2 F(2x2)" if entry[6] & 4 else MODE_NAMES[entry[0]]
        counts[name] = counts.get(name, 0) + 1
    print(f"fp_cases: seed {opts.seed}: {len(passes)} passes "
          + ", ".join(f"{name} {count}" for name, count in sorted(counts.items())))


if __name__ == "__main__":
    main()
