#!/usr/bin/env python3
"""Write the FP16 input transform cases of the unit testbench.

Each case holds scratchpad words, a list of steps and, for every step that is
not idle, the expected V of all 16 groups and 8 lanes as FP32 bits. Expected
values come from the exact transform in Python fractions, rounded once to
FP32, with the special-value rules of the interface specification (section
Numerics, FP16). `make cases` writes them into the build folder:

    python3 dv/itx/gen_cases.py --out build/itx_cases
"""
import argparse
import os
import random
import struct
from fractions import Fraction

import numpy as np

BT4 = (
    (4, 0, -5, 0, 1, 0),
    (0, -4, -4, 1, 1, 0),
    (0, 4, -4, -1, 1, 0),
    (0, -2, -1, 2, 1, 0),
    (0, 2, -1, -2, 1, 0),
    (0, 4, 0, -5, 0, 1),
)
BT2 = ((1, 0, -1, 0), (0, 1, 1, 0), (0, -1, 1, 0), (0, 1, 0, -1))
# Stride-2 F(2x2): B'^T of F(3x3,2x2), points 0, +1, -1 and infinity
BT2P = ((1, 0, -1, 0), (0, 1, 1, 0), (0, -1, 1, 0), (0, -1, 0, 1))
# A phase tile entry that is not read: a term of value +0 wherever its coefficient is nonzero
FORCED = None

MODE = {"direct": 0, "wino2": 1, "wino4": 2, "dw": 3, "conv1": 4, "matmul": 5}
LANES = 8
GROUPS = 16
ACC_RMW_LAT = 4
QNAN32 = 0x7FC00000
PINF32 = 0x7F800000
NINF32 = 0xFF800000
MAX16 = 0x7BFF


# FP16 values: ("nan",), ("inf", sign) or ("fin", sign, exact Fraction magnitude)
def half_value(bits):
    sign = bits >> 15
    exponent = (bits >> 10) & 0x1F
    fraction = bits & 0x3FF
    if exponent == 0x1F:
        return ("nan",) if fraction else ("inf", sign)
    if exponent == 0:
        return ("fin", sign, Fraction(fraction, 1 << 24))
    return ("fin", sign, Fraction(1024 + fraction, 1 << 10) * Fraction(2) ** (exponent - 15))


def rne32(value):
    """Round an exact Fraction to FP32 bits, nearest even, with subnormals."""
    if value == 0:
        return 0
    sign = 1 if value < 0 else 0
    mag = -value if sign else value
    exponent = mag.numerator.bit_length() - mag.denominator.bit_length()
    if Fraction(2) ** exponent > mag:
        exponent -= 1
    exponent = max(exponent, -126)
    scaled = mag / Fraction(2) ** (exponent - 23)
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2 == 1):
        whole += 1
    if whole == 1 << 24:
        whole >>= 1
        exponent += 1
    if exponent > 127:
        return (sign << 31) | 0x7F800000
    if whole < 1 << 23:
        return (sign << 31) | whole
    return (sign << 31) | ((exponent + 127) << 23) | (whole - (1 << 23))


def exact_sum(terms):
    """Sum of (coefficient, FP16 bits) terms with the specification's special rules.

    FORCED in place of the bits is a term of value +0, whatever its coefficient's sign."""
    values = []
    negative = []
    for c, b in terms:
        if c == 0:
            continue
        if b is FORCED:
            values.append((c, ("fin", 0, Fraction(0))))
            negative.append(False)
            continue
        v = half_value(b)
        values.append((c, v))
        negative.append(v[0] != "nan" and (c < 0) != bool(v[1]))
    if any(v[0] == "nan" for _, v in values):
        return QNAN32
    pos_inf = any(v[0] == "inf" and not n for (_, v), n in zip(values, negative))
    neg_inf = any(v[0] == "inf" and n for (_, v), n in zip(values, negative))
    if pos_inf and neg_inf:
        return QNAN32
    if pos_inf:
        return PINF32
    if neg_inf:
        return NINF32
    total = sum((c * (-v[2] if v[1] else v[2]) for c, v in values), Fraction(0))
    if all(v[2] == 0 for _, v in values):
        return 0x80000000 if all(negative) else 0
    if total == 0:
        return 0
    bits = rne32(total)
    check = np.float32(float(total))
    assert struct.unpack("<I", struct.pack("<f", check))[0] == bits, (total, hex(bits))
    return bits


def transform(kind, tile, round_):
    """V of one lane: 16 groups of FP32 bits."""
    out = []
    if kind == "wino4":
        for group in range(GROUPS):
            position = 16 * round_ + group
            if position >= 36:
                out.append(0)
                continue
            i, j = divmod(position, 6)
            terms = [(BT4[i][k] * BT4[j][l], tile[k][l]) for k in range(6) for l in range(6)]
            out.append(exact_sum(terms))
    elif kind in ("wino2", "phase"):
        bt = BT2P if kind == "phase" else BT2
        for group in range(GROUPS):
            i, j = divmod(group, 4)
            terms = [(bt[i][k] * bt[j][l], tile[k][l]) for k in range(4) for l in range(4)]
            out.append(exact_sum(terms))
    else:
        for group in range(GROUPS):
            out.append(exact_sum([(1, tile[0][group])]))
    return out


class Case:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        self.mem = {}
        self.steps = []

    # Value generators
    def finite(self):
        rng = self.rng
        exponent = rng.choice([rng.randint(0, 30), rng.randint(10, 20), rng.randint(12, 17)])
        return (rng.randint(0, 1) << 15) | (exponent << 10) | rng.randint(0, 1023)

    def value(self, special_pct):
        rng = self.rng
        pick = rng.random() * 100
        if pick < special_pct:
            return rng.choice([0x7C00, 0xFC00, 0x7E00, 0x7C01 + rng.randint(0, 1022), 0xFE00])
        if pick < special_pct + 4:
            return rng.choice([0x0000, 0x8000, MAX16, 0x8000 | MAX16, 0x0001, 0x8001])
        return self.finite()

    def region(self, base, rows, pitch, width, special_pct, planes, plane_pitch):
        for p in range(planes):
            for y in range(rows):
                for x in range(width):
                    address = base + p * plane_pitch + y * pitch + x
                    self.mem[address] = [self.value(special_pct) for _ in range(LANES)]

    def pixel(self, address, lane):
        return self.mem.get(address, [0] * LANES)[lane]

    def add_step(self, mode, stride2, round_, mask, plane, pitch, ix, iy, swap, idle=False):
        step = dict(mode=mode, stride2=stride2, round=round_, mask=mask, plane=plane,
                    pitch=pitch, ix=ix, iy=iy, swap=swap, last=0, idle=idle, v=None)
        if not idle:
            size = {"wino4": 6, "wino2": 4}.get(mode, 1)
            phased = mode == "wino2" and stride2
            p, q = divmod(round_, 2)
            lanes = []
            for lane in range(LANES):
                if not (mask >> lane) & 1:
                    lanes.append([0] * GROUPS)
                    continue
                if phased:
                    # Rows iy + p + 2a, columns ix + q + 2b; last row (p = 1) and column (q = 1)
                    # forced
                    tile = [[FORCED if (p and a == 3) or (q and b == 3) else
                             self.pixel(plane + (iy + p + 2 * a) * pitch + ix + q + 2 * b, lane)
                             for b in range(4)] for a in range(4)]
                    lanes.append(transform("phase", tile, round_))
                    continue
                if size > 1:
                    tile = [[self.pixel(plane + (iy + k) * pitch + ix + l, lane)
                             for l in range(size)] for k in range(size)]
                else:
                    step_x = 2 if stride2 else 1
                    tile = [[self.pixel(plane + iy * pitch + ix + step_x * g, lane)
                             for g in range(GROUPS)]]
                lanes.append(transform(mode if size > 1 else "direct", tile, round_))
            step["v"] = [[lanes[i][g] for i in range(LANES)] for g in range(GROUPS)]
        self.steps.append(step)

    def task(self, mode, stride2, base, pitch, plane_pitch, planes, tiles, taps, mask, idle_pct=4):
        """Passes over (plane, tap or round) of the tiles, as the sequencer issues them."""
        stride = 2 if stride2 else 1
        passes = []
        for p in range(planes):
            if mode == "wino4":
                passes += [(p, 0, r) for r in range(3)]
            elif mode == "wino2" and stride2:
                passes += [(p, 0, phase) for phase in range(4)]
            else:
                passes += [(p, t, 0) for t in taps]
        for p, tap, round_ in passes:
            ky, kx = divmod(tap, 3)
            for n, (tr, tc) in enumerate(tiles):
                if mode == "wino4":
                    ix, iy = 4 * tc, 4 * tr
                elif mode == "wino2" and stride2:
                    ix, iy = 6 * tc, 6 * tr
                elif mode == "wino2":
                    ix, iy = 2 * tc, 2 * tr
                else:
                    ix, iy = 16 * stride * tc + kx, stride * tr + ky
                self.add_step(mode, stride2, round_, mask, base + p * plane_pitch, pitch, ix, iy,
                              n == 0)
                if self.rng.random() * 100 < idle_pct:
                    self.add_step(mode, stride2, round_, mask, base + p * plane_pitch, pitch,
                                  ix, iy, False, idle=True)
            for _ in range(len(tiles), ACC_RMW_LAT):
                self.add_step(mode, stride2, round_, mask, base + p * plane_pitch, pitch, 0, 0,
                              False, idle=True)
        self.steps[-1]["last"] = 1

    def random_task(self, mode, stride2, special_pct, base, conflict_free=False,
                    tile_cols=None, tile_rows=None, start_col=None):
        rng = self.rng
        stride = 2 if stride2 else 1
        if tile_cols is None:
            tile_cols = rng.randint(1, {"wino4": 8, "wino2": 10}.get(mode, 2))
        if tile_rows is None:
            tile_rows = rng.randint(1, 2)
        if start_col is None:
            start_col = rng.randint(0, 2 if mode in ("wino2", "wino4") else 1)
        if mode == "wino4":
            width, rows = 4 * (start_col + tile_cols) + 2, 4 * tile_rows + 2
        elif mode == "wino2" and stride2:
            width, rows = 6 * (start_col + tile_cols) + 1, 6 * tile_rows + 1
        elif mode == "wino2":
            width, rows = 2 * (start_col + tile_cols) + 2, 2 * tile_rows + 2
        else:
            width = 16 * stride * (start_col + tile_cols) + 2 * stride + 1
            rows = stride * tile_rows + 2
        pitch = width + rng.randint(0, 9)
        if conflict_free or rng.random() < 0.5:
            pitch = pitch - pitch % 16 + (18 if mode == "wino2" and stride2 else 20)
        planes = rng.randint(1, 2)
        plane_pitch = rows * pitch + rng.randint(0, 5)
        self.region(base, rows, pitch, width, special_pct, planes, plane_pitch)
        taps = [0]
        if mode in ("direct", "dw"):
            taps = sorted(rng.sample(range(9), rng.randint(1, 3)))
        mask = 0xFF if rng.random() < 0.7 else rng.randint(1, 255)
        tiles = [(r, c) for r in range(tile_rows) for c in range(start_col, start_col + tile_cols)]
        self.task(mode, stride2, base, pitch, plane_pitch, planes, tiles, taps, mask)
        return base + planes * plane_pitch + 64

    def write(self, folder):
        path = os.path.join(folder, self.name + ".txt")
        with open(path, "w") as out:
            out.write("# Generated by dv/itx/gen_cases.py, do not edit\n")
            out.write(f"words {len(self.mem)}\n")
            for address in sorted(self.mem):
                word = 0
                for lane, half in enumerate(self.mem[address]):
                    word |= half << (16 * lane)
                out.write(f"{address} {word:032x}\n")
            out.write(f"steps {len(self.steps)}\n")
            for s in self.steps:
                out.write(f"{MODE[s['mode']]} {s['stride2']} {s['round']} {s['mask']} {s['plane']} "
                          f"{s['pitch']} {s['ix']} {s['iy']} {int(s['swap'])} {s['last']} "
                          f"{int(s['idle'])}\n")
                if s["v"] is not None:
                    out.write(" ".join(f"{s['v'][g][i]:08x}" for g in range(GROUPS)
                                       for i in range(LANES)) + "\n")
        print(f"{path}: {len(self.mem)} words, {len(self.steps)} steps")


def case_direct(folder):
    case = Case("fp16_direct", 11)
    base = 100
    for mode in ("direct", "dw", "conv1", "matmul", "direct", "dw"):
        for stride2 in (0, 1):
            if mode == "matmul" and stride2:
                continue
            base = case.random_task(mode, stride2, 3, base)
    case.write(folder)


def case_wino2(folder):
    case = Case("fp16_wino2", 12)
    base = 40
    for _ in range(6):
        base = case.random_task("wino2", 0, 3, base)
    case.write(folder)


def case_wino4(folder):
    case = Case("fp16_wino4", 13)
    base = 300
    for n in range(5):
        base = case.random_task("wino4", 0, 2, base)
    case.write(folder)


def case_special(folder):
    """Directed values: largest finite, subnormals, infinities, NaN corners, zeros, ties."""
    case = Case("fp16_special", 14)
    pitch = 36
    base = 2000
    tiles = []

    def put_tile(x0, y0, size, fill):
        for k in range(size):
            for l in range(size):
                case.mem[base + (y0 + k) * pitch + x0 + l] = [fill(lane, k, l) for lane in range(LANES)]

    # Largest finite inputs with the signs of B^T rows, so that V exceeds the FP16 range
    def largest(lane, k, l):
        i, j = lane % 6, (lane * 5 + 1) % 6
        sign = (BT4[i][k] * BT4[j][l]) < 0
        return (0x8000 if sign else 0) | MAX16

    # Subnormals and tiny normals, exact in sum
    def tiny(lane, k, l):
        return case.rng.choice([0x0001, 0x8001, 0x03FF, 0x83FF, 0x0400, 0x8400, 0x0200])

    # One infinity, both infinities, a NaN at a tile corner
    def with_inf(lane, k, l):
        if lane == 0 and (k, l) == (2, 3):
            return 0x7C00
        if lane == 1 and (k, l) in ((1, 1), (4, 4)):
            return 0x7C00 if k == 1 else 0xFC00
        if lane == 2 and (k, l) == (0, 0):
            return 0x7E00
        if lane == 3 and (k, l) == (5, 5):
            return 0xFE01
        if lane == 4 and (k, l) == (0, 5):
            return 0x7C00
        if lane == 5 and (k, l) == (3, 0):
            return 0xFC00
        return case.finite()

    # Signed zeros, and values that cancel exactly
    def zeros(lane, k, l):
        if lane < 2:
            return 0x8000
        if lane < 4:
            return case.rng.choice([0x0000, 0x8000])
        if lane < 6:
            return 0x3C00 if (k + l) % 2 else 0xBC00
        return 0x0000

    # Ties: 1024 plus half an FP32 unit, plus a little more, plus one and a half units
    def ties(lane, k, l):
        if (k, l) == (1, 1):
            return 0x6400
        if (k, l) == (1, 2):
            return [0x0400, 0x0401, 0x0600, 0x8400, 0x0000, 0x0001, 0x0200, 0x0100][lane]
        return 0x0000

    fills = (largest, tiny, with_inf, zeros, ties)
    for n, fill in enumerate(fills):
        put_tile(6 * n, 0, 6, fill)
        put_tile(6 * n, 6, 6, fill)
    # F(4x4) tiles over each pattern, every round
    for round_ in range(3):
        for n in range(len(fills)):
            case.add_step("wino4", 0, round_, 0xFF, base, pitch, 6 * n, 0, n == 0)
    # F(2x2) tiles at the same corners, so the NaN corner and infinities land on 4x4 windows
    for n in range(len(fills)):
        case.add_step("wino2", 0, 0, 0xFF, base, pitch, 6 * n, 0, n == 0)
        case.add_step("wino2", 0, 0, 0xFF, base, pitch, 6 * n + 2, 8, False)
    # Direct rows across the patterns, stride 1 and 2, with masked lanes
    for y in (1, 7):
        case.add_step("direct", 0, 0, 0xFF, base, pitch, 0, y, True)
        case.add_step("direct", 0, 0, 0xFF, base, pitch, 16, y, False)
        case.add_step("dw", 1, 0, 0x3F, base, pitch, 0, y, True)
        case.add_step("conv1", 0, 0, 0x81, base, pitch, 2, y, True)
    case.steps[-1]["last"] = 1
    case.write(folder)


def case_wino2_s2(folder):
    """Stride-2 F(2x2) phase tiles: random regions, pitches of 2 modulo 16 and others."""
    case = Case("fp16_wino2_s2", 16)
    base = 60
    for n in range(6):
        base = case.random_task("wino2", 1, 3, base, conflict_free=(n % 3 == 0))
    # A row of tiles that starts in the strip's middle, single-tile rows, and a single tile
    # whose four passes read the same columns
    base = case.random_task("wino2", 1, 3, base, tile_cols=5, tile_rows=2, start_col=2)
    base = case.random_task("wino2", 1, 3, base, tile_cols=1, tile_rows=2, start_col=0)
    case.random_task("wino2", 1, 3, base, tile_cols=1, tile_rows=1, start_col=1)
    case.write(folder)


def case_special_s2(folder):
    """Directed stride-2 F(2x2) phase tiles, one 7x7 input block each.

    Pixel (p + 2a, q + 2b) of a block belongs to phase 2p + q alone, so each fill gives
    every phase its own values. Row 7 and column 7, where the forced zeros of p = 1 and
    q = 1 would be read, hold NaN."""
    case = Case("fp16_special_s2", 17)
    blocks = []

    def put_block(base, pitch, fill):
        for r in range(8):
            for c in range(8):
                if r == 7 or c == 7:
                    case.mem[base + r * pitch + c] = [0x7E00] * LANES
                    continue
                p, a = r % 2, r // 2
                q, b = c % 2, c // 2
                case.mem[base + r * pitch + c] = [fill(lane, p, q, a, b) for lane in range(LANES)]
        blocks.append((base, pitch))

    # Largest finite inputs with the signs of one position's coefficients
    def largest(lane, p, q, a, b):
        i, j = divmod((5 * lane + 3 * (2 * p + q)) % GROUPS, 4)
        return (0x8000 if BT2P[i][a] * BT2P[j][b] < 0 else 0) | MAX16

    # Subnormals and tiny normals, exact in sum
    def tiny(lane, p, q, a, b):
        return case.rng.choice([0x0001, 0x8001, 0x03FF, 0x83FF, 0x0400, 0x8400, 0x0200])

    # One infinity, both infinities, NaN at a corner and at an entry read by one row only
    def with_inf(lane, p, q, a, b):
        if lane == 0 and (a, b) == (1, 2):
            return 0x7C00
        if lane == 1 and (a, b) in ((1, 1), (2, 2)):
            return 0x7C00 if a == 1 else 0xFC00
        if lane == 2 and (a, b) == (0, 0):
            return 0x7E00
        if lane == 3 and (a, b) == (2, 2):
            return 0xFE01
        if lane == 4 and (a, b) == (0, 1):
            return 0x7E00
        if lane == 5 and (a, b) == (3, 0):
            return 0xFC00
        if lane == 6 and (a, b) == (2, 3):
            return 0x7C00
        return case.finite()

    # Zeros signed so that every term of one position is -0; a forced zero there gives +0
    def zero_target(offset):
        def fill(lane, p, q, a, b):
            i, j = divmod((lane + offset) % GROUPS, 4)
            coefficient = BT2P[i][a] * BT2P[j][b]
            if coefficient == 0:
                return case.rng.choice([0x0000, 0x8000])
            return 0x8000 if coefficient > 0 else 0x0000
        return fill

    # Every input -0, every input +0, and values that cancel exactly
    def zeros(lane, p, q, a, b):
        if lane < 2:
            return 0x8000
        if lane < 4:
            return 0x0000
        if lane < 6:
            return 0x3C00 if (a + b) % 2 else 0xBC00
        return case.rng.choice([0x0000, 0x8000])

    # Ties: 1024 plus half an FP32 unit and neighbours
    def ties(lane, p, q, a, b):
        if (a, b) == (1, 1):
            return 0x6400
        if (a, b) == (1, 2):
            return [0x0400, 0x0401, 0x0600, 0x8400, 0x0000, 0x0001, 0x0200, 0x0100][lane]
        return 0x0000

    # A forced slot that were read would hold a word of the block before it, so the block
    # of largest values comes last
    fills = (ties, tiny, with_inf, zero_target(0), zero_target(8), zero_target(4), zeros, largest)
    base = 8000
    for n, fill in enumerate(fills):
        pitch = 34 if n % 2 == 0 else 37
        put_block(base, pitch, fill)
        base += 8 * pitch + 16
    for phase in range(4):
        for n, (block, pitch) in enumerate(blocks):
            case.add_step("wino2", 1, phase, 0xFF, block, pitch, 0, 0, n == 0)
    case.steps[-1]["last"] = 1
    case.write(folder)


def case_rate_s2(folder):
    """Stride-2 F(2x2) passes of 16 phase tiles at a row pitch of 2 modulo 16."""
    case = Case("fp16_rate_s2", 18)
    base = 700
    pitch = 18 + 16 * 6
    rows = 13
    case.region(base, rows, pitch, 6 * 16 + 1, 1, 1, rows * pitch)
    tiles = [(0, c) for c in range(16)]
    case.task("wino2", 1, base, pitch, rows * pitch, 1, tiles, [0], 0xFF, 0)
    tiles = [(1, c) for c in range(16)]
    case.task("wino2", 1, base, pitch, rows * pitch, 1, tiles, [0], 0x7F, 0)
    case.write(folder)


def case_rate(folder):
    """Long passes on a conflict-free pitch for the step rate."""
    case = Case("fp16_rate", 15)
    base = 500
    pitch = 20 + 16 * 10
    rows = 6
    case.region(base, rows, pitch, 4 * 16 + 2, 1, 1, rows * pitch)
    tiles = [(0, c) for c in range(16)]
    case.task("wino4", 0, base, pitch, rows * pitch, 1, tiles, [0], 0xFF, 0)
    tiles = [(0, c) for c in range(32)]
    case.task("wino2", 0, base, pitch, rows * pitch, 1, tiles, [0], 0xFF, 0)
    tiles = [(0, c) for c in range(4)]
    case.task("direct", 0, base, pitch, rows * pitch, 1, tiles, [4], 0xFF, 0)
    tiles = [(0, c) for c in range(2)]
    case.task("direct", 1, base, pitch, rows * pitch, 1, tiles, [0, 1], 0xFF, 0)
    case.write(folder)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="dv/tests/cases/itx")
    opts = parser.parse_args()
    os.makedirs(opts.out, exist_ok=True)
    case_direct(opts.out)
    case_wino2(opts.out)
    case_wino4(opts.out)
    case_special(opts.out)
    case_rate(opts.out)
    case_wino2_s2(opts.out)
    case_special_s2(opts.out)
    case_rate_s2(opts.out)


if __name__ == "__main__":
    main()
