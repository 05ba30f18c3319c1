#!/usr/bin/env python3
"""Accumulator vectors: steps, jobs and the drain beats that they must give.

The expected beats come from this file's own reference of the FP16 numerics
(FP32 read-modify-write in NumPy float32, the output transform as a fused sum
in exact integers) and of the INT8 accumulation. INT8 stride-2 F(2x2) layers
built from raw inputs and kernels take their expected pixels from a direct
stride-2 convolution of the same data. The FP16 testbench runs it at the start
of each test; the files go to --out and are never committed.
"""
import argparse
import os
import sys

# Keep NumPy's BLAS on one thread. By default it starts a thread for every
# processor in each run, beside the slots that the calling testbench holds.
os.environ["OPENBLAS_NUM_THREADS"] = "1"

import numpy as np  # noqa: E402

# Layer modes, as in the descriptor
MODE_DIRECT, MODE_WINO2, MODE_WINO4, MODE_DW, MODE_CONV1, MODE_MATMUL = range(6)
DIRECT_MODES = (MODE_DIRECT, MODE_DW, MODE_CONV1, MODE_MATMUL)

GROUPS = 16
LANES = 8
ROWS = 64
ROUND_ROWS = 16
ACC_W = 36
RMW_STEPS = 4
FSUM_P = 24
FSUM_G = 3
QNAN32 = 0x7FC00000

AT2 = [[1, 1, 1, 0], [0, 1, -1, -1]]
AT3 = [[1, 1, 1, 0], [0, 1, -1, 0], [0, 1, 1, 1]]

# Stride-2 F(2x2): F(3x3,2x2) on the four phases, with 2G' for INT8
BT3 = [[1, 0, -1, 0], [0, 1, 1, 0], [0, -1, 1, 0], [0, -1, 0, 1]]
G3X2 = [[2, 0], [1, 1], [1, -1], [0, 2]]
PHASES = 4
AT4 = [[1, 1, 1, 1, 1, 0], [0, 1, -1, 2, -2, 0], [0, 1, 1, 4, 4, 0], [0, 1, -1, 8, -8, 1]]

# Named vector sets: profile, data seed, accumulations
VECTOR_SETS = {
    "acc_fp_random": ("random", 101, 24),
    "acc_fp_specials": ("specials", 102, 20),
    "acc_fp_cancel": ("cancel", 103, 20),
    "acc_fp_overflow": ("overflow", 104, 16),
    "acc_fp_f4": ("f4", 105, 16),
    "acc_fp_f4_stale": ("f4_stale", 106, 18),
    "acc_fp_xform": ("xform", 107, 24),
    "acc_fp_direct": ("direct", 108, 12),
    "acc_fp_mixed": ("mixed", 109, 24),
    "acc_fp_directed": ("directed", 110, 8),
    "acc_fp_s2": ("s2", 111, 24),
    "acc_fp_s2_directed": ("s2_directed", 112, 7),
    "acc_s2_int": ("s2_int", 113, 16),
    "acc_s2_bounds": ("s2_bounds", 114, 8),
    "acc_fp_window": ("window", 115, 8),
}

FP32_MAX = 0x7F7FFFFF
FP32_INF = 0x7F800000
FP32_ONE = 0x3F800000
NEG = 0x80000000

# Directed values: FP32 bits written as they are
KEPT = [NEG, 0, 1, NEG | 1, 0x007FFFFF, FP32_MAX, NEG | FP32_MAX, FP32_INF, NEG | FP32_INF,
        0x7FC00000, 0x7F800001, 0xFFC00123, FP32_ONE, 0x00800000]

# Directed pairs of a write and an add, with the IEEE results they test
PAIRS = [
    (NEG, NEG),                        # -0 + -0 = -0
    (NEG, 0), (0, NEG),                # +0
    (0x40490FDB, 0xC0490FDB),          # x + -x = +0
    (FP32_INF, NEG | FP32_INF),        # NaN
    (FP32_INF, FP32_MAX),              # inf
    (FP32_MAX, FP32_MAX),              # overflow to inf
    (NEG | FP32_MAX, NEG | 0x73000000),  # overflow by rounding
    (0x00000003, 0x80000001),          # subnormal difference
    (0x007FFFFF, 0x00000001),          # subnormal to normal
    (0x00800000, 0x80000001),          # normal to subnormal
    (FP32_ONE, 0x33800000),            # tie to even, down
    (0x3F800001, 0x33800000),          # tie to even, up
    (FP32_ONE, 0xB3800000),            # 1 - 2^-24, exact
    (0x7FC00000, FP32_ONE),            # NaN stays NaN
]

# Directed accumulations: mode, tiles, input blocks
DIRECTED = [
    (MODE_CONV1, 4, 1),   # specials written as they are
    (MODE_MATMUL, 4, 2),  # IEEE pairs
    (MODE_WINO2, 2, 1),   # transforms of signed zeros
    (MODE_WINO4, 2, 1),   # transform overflow
    (MODE_WINO4, 2, 1),   # subnormal transforms
    (MODE_WINO4, 2, 2),   # cancellation to +0, -0 sums
    (MODE_WINO2, 2, 1),   # NaN at a tile corner, infinities of both signs
    (MODE_WINO4, 1, 1),   # infinities read by one output each
]


# Fused sums worked by hand from the specification's rule: terms, result
HAND_SUMS = [
    ([(0x3FFFFFFF, 0, 0)] * 25, 0x4247FFFF),                            # 50 - 25 * 2^-23, rounded down
    ([(FP32_ONE, 0, 0), (FP32_ONE, 1, 0), (0x32FFFFFF, 0, 0)], 0x32C00000),  # one window bit and sticky
    ([(FP32_ONE, 0, 0), (FP32_ONE, 1, 0), (0x327FFFFF, 0, 0)], 0x32000000),  # sticky alone at the limit
    ([(FP32_ONE, 0, 0), (FP32_ONE, 1, 0), (0x31FFFFFF, 1, 0)], 0xB2000000),  # negative sticky past it
    ([(FP32_ONE, 0, 0), (FP32_ONE, 1, 0), (0x33C00001, 0, 0)], 0x33D00000),  # guard bits and sticky
    ([(FP32_ONE, 0, 0), (0x33800000, 0, 0), (0x32000000, 0, 0)], 0x3F800001),  # tie broken by sticky
    ([(FP32_ONE, 0, 0), (0x33800000, 0, 0), (0x32000000, 1, 0)], FP32_ONE),
    ([(0xBD000000, 0, 0)] * 24 + [(0x3F400001, 0, 0)], 0x33800000),     # sign follows the large term
    ([(0xBD000000, 0, 0)] * 24 + [(0x3F3FFFFF, 0, 0)], 0xB3800000),     # sign follows the small ones
    ([(0xBD000000, 0, 0)] * 24 + [(0x3F400000, 0, 0)], 0),
    ([(FP32_ONE, 0, 6), (0x42800000, 1, 0), (NEG, 0, 0)], 0),           # 64 - 64 - 0
    ([(NEG, 0, 0), (0, 1, 0)], NEG),
    ([(NEG, 0, 0), (0, 0, 0)], 0),
]

WINDOW_CASES = 8


def window_terms(case, count, variant, rng):
    """Sign, exponent field and fraction of each term of one window case.

    A zero exponent field stands for a subnormal or zero entry, which the
    coefficient does not scale.
    """
    top = int(rng.integers(60, 200))
    ones = (1 << 23) - 1
    sign = variant % 2
    limit = FSUM_P + FSUM_G

    def fraction():
        return int(rng.integers(1 << 23))

    def pairs(number, spread):
        fields = [top] + [top - int(rng.integers(0, spread)) for _ in range(number - 1)]
        return [(sign ^ n, field, part) for field in fields for part in [fraction()] for n in range(2)]

    # Largest significands at one exponent and one sign
    if case == 0:
        return [(sign, top, ones)] * count
    if case == 1:
        return [(sign, 254, ones)] * count

    # Exact cancellation, with sticky bits that cancel too
    if case == 2:
        terms = pairs(count // 2, limit + 3)
        return terms + [(int(rng.integers(2)), 0, 0)] * (count - len(terms))

    # Cancellation down to the guard bits or the sticky bit alone
    if case == 3:
        distance = [limit - 3, limit - 2, limit - 1, limit, limit + 1, limit + 13][variant // 2 % 6]
        low = (variant // 12 % 2, top - distance, 0 if variant % 3 == 0 else fraction())
        terms = pairs((count - 1) // 2, 20) + [low]
        return terms + [(sign, 0, 0)] * (count - len(terms))

    # Terms at, one below and one above the shift limit
    if case == 4:
        terms = [(sign, top, fraction())]
        for _ in range(count - 1):
            part = [0, 1, ones, fraction()][int(rng.integers(4))]
            terms.append((int(rng.integers(2)), top - limit + int(rng.integers(-1, 2)), part))
        return terms

    # One large term against many of the other sign, a few units apart
    if case == 5:
        small = [(top - 5 - int(rng.integers(2)), fraction()) for _ in range(count - 1)]
        lowest = min(field for field, _ in small) - 150
        total = sum(((1 << 23) | part) << (field - 150 - lowest) for field, part in small)
        large = rne32(0, total, lowest) + int(rng.integers(-3, 4))
        terms = [(1 - sign, field, part) for field, part in small]
        terms.insert(int(rng.integers(count)), (sign, large >> 23, large & ones))
        return terms

    # Subnormal entries beside small normal terms, or all subnormal of one or both signs
    if case == 6:
        if variant % 2:
            signs = [variant // 2 % 2] * count if variant % 4 == 1 else rng.integers(0, 2, count)
            return [(int(signs[n]), 0, int(rng.integers(1 << 22, 1 << 23))) for n in range(count)]
        return [(int(rng.integers(2)), 0 if n % 2 else int(rng.integers(7, 32)), fraction())
                for n in range(count)]

    # Zeros of both signs among cancelling terms, or zeros alone
    if variant % 3 == 1:
        return [(1, 0, 0)] * count
    if variant % 3 == 2:
        return [(int(rng.integers(2)), 0, 0) for _ in range(count)]
    terms = pairs(count // 4, 10)
    terms += [(int(rng.integers(2)), 0, 0) for _ in range(count - len(terms))]
    return [terms[k] for k in rng.permutation(count)]


def window_entries(case, at, target, variant, rng):
    """Accumulator entries of one tile and lane, shaped for one output's terms.

    A term is an entry times a coefficient of plus or minus 2^k, so each
    entry is its term with the exponent lowered by k and the sign changed
    with the coefficient. The other entries are random.
    """
    size = len(at[0])
    a, b = divmod(target, len(at))
    spots = [(i, j, at[a][i] * at[b][j]) for i in range(size) for j in range(size) if at[a][i] * at[b][j]]
    fill = random_fp32(rng, size * size, "clean")
    entries = [fill[size * i:size * (i + 1)] for i in range(size)]
    terms = window_terms(case, len(spots), variant, rng)
    for (i, j, coefficient), (sign, field, part) in zip(spots, terms):
        if field:
            field -= abs(coefficient).bit_length() - 1
        entries[i][j] = ((sign ^ (coefficient < 0)) << 31) | (field << 23) | part

    # Stop on a case that misses its own aim
    result = output_pixel(entries, at, a, b)
    aims = {1: {FP32_INF | (variant % 2) << 31}, 2: {0}, 7: [{0}, {NEG}, {0, NEG}][variant % 3]}
    if case in aims and result not in aims[case]:
        sys.exit(f"acc_ref: window case {case} variant {variant} sums to {result:08x}")
    return entries


# Directed stride-2 accumulations: tiles, input blocks (four phase passes each)
DIRECTED_S2 = [
    (3, 1),  # NaN at tile corners
    (4, 1),  # infinities of both signs
    (3, 1),  # signed zeros
    (3, 1),  # subnormals
    (3, 1),  # cancellation in the transform
    (2, 1),  # cancellation in the accumulation
    (2, 1),  # overflow of the transform
]


def directed_s2_value(case, index, tile, pos, lane, entry, rng):
    """Bits of one psum of a directed stride-2 accumulation, or None for a random one.

    Pass 0 writes the value under test; later passes add -0, which keeps every
    entry as it is, or the values that the case itself needs.
    """
    if case == 5:
        if index == 1:
            return entry ^ NEG
        return NEG if index == 3 or (index == 2 and tile == 1) else None
    if index > 0:
        return None if case == 1 else NEG
    if case == 0:
        corners = {0: {0: 0x7FC00000}, 1: {15: 0x7F800001 + lane}, 2: {3: 0x7FC00000, 12: 0xFFC00123}}
        return corners.get(tile, {}).get(pos)
    if case == 1:
        spots = {0: {5: FP32_INF}, 1: {10: NEG | FP32_INF}, 2: {6: FP32_INF, 9: FP32_INF},
                 3: {0: FP32_INF, 15: NEG | FP32_INF}}
        return spots[tile].get(pos)
    if case == 2:
        if tile == 0:
            return NEG
        return (NEG if (pos + lane) % 2 else 0) if tile == 1 else 0
    if case == 3:
        if tile == 0:
            return 1 | (NEG if lane >= 4 and pos % 3 == 0 else 0)
        if tile == 1:
            return int(rng.integers(1, 1 << 23)) | (NEG if rng.random() < 0.5 else 0)
        return 0x007FFFFF | (NEG if pos in (5, 10) and lane % 2 else 0)
    if case == 4:
        base = 0x3F800000 + lane * 0x00123457
        if tile == 0:
            return base
        if tile == 1:
            return base + int(rng.integers(-2, 3))
        return base | (NEG if (pos // 4 + pos % 4) % 2 else 0)
    if case == 6:
        return FP32_MAX if tile == 0 else FP32_MAX | (NEG if pos % 2 else 0)
    return None


def directed_value(case, index, tile, pos, lane, rng):
    """Bits of one psum of a directed accumulation, or None for a random one."""
    flat = (tile * GROUPS + pos) * LANES + lane
    if case == 0:
        return KEPT[flat % len(KEPT)]
    if case == 1:
        return PAIRS[flat % len(PAIRS)][min(index, 1)]
    if case == 2:
        return NEG if tile == 0 else (NEG if (pos + lane) % 2 else 0)
    if case == 3:
        return FP32_MAX if tile == 0 else (FP32_MAX | (NEG if pos % 2 else 0))
    if case == 4:
        return 1 if tile == 0 else (int(rng.integers(1, 1 << 23)) | (NEG if rng.random() < 0.5 else 0))
    if case == 5:
        return None
    if case == 6:
        if tile == 0:
            return 0x7FC00000 if pos == 0 else None
        return {5: FP32_INF, 10: NEG | FP32_INF, 15: FP32_INF}.get(pos)
    if case == 7:
        return {0: FP32_INF, 35: NEG | FP32_INF}.get(pos)
    return None


# Number helpers
def is_nan(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def is_inf(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF == 0


def rne32(sign, mag, exp):
    """FP32 bits of (-1)^sign * mag * 2^exp, rounded to nearest even once."""
    if mag == 0:
        return sign << 31
    top = mag.bit_length() - 1 + exp
    quantum = max(top - 23, -149)
    shift = quantum - exp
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
        quantum += 1
    if sig < 1 << 23:
        return (sign << 31) | sig
    biased = quantum + 150
    if biased >= 255:
        return (sign << 31) | 0x7F800000
    return (sign << 31) | (biased << 23) | (sig - (1 << 23))


def fsum(terms, width, guard):
    """Fused sum of terms (bits, coefficient sign, coefficient power of two)."""
    nan = False
    pos_inf = neg_inf = False
    finite = []
    all_neg = True
    for bits, neg, power in terms:
        sign = (bits >> 31) ^ neg
        if not sign:
            all_neg = False
        exponent = (bits >> 23) & 0xFF
        fraction = bits & 0x7FFFFF
        if exponent == 0xFF:
            if fraction:
                nan = True
            elif sign:
                neg_inf = True
            else:
                pos_inf = True
            continue
        mant = ((1 << 23) if exponent else 0) | fraction
        if mant:
            finite.append((sign, mant, max(exponent, 1) - 150 + power))
    if nan or (pos_inf and neg_inf):
        return QNAN32
    if pos_inf or neg_inf:
        return (neg_inf << 31) | 0x7F800000
    if not finite:
        return (1 << 31) if all_neg else 0
    anchor = max(q + width for _, _, q in finite)
    lsb = anchor - width - guard
    total = 0
    for sign, mant, q in finite:
        shift = q - lsb
        if shift >= 0:
            jammed = (mant << shift) << 1
        else:
            kept = mant >> -shift
            jammed = 2 * kept + (1 if kept << -shift != mant else 0)
        total += -jammed if sign else jammed
    if total == 0:
        return 0
    return rne32(1 if total < 0 else 0, abs(total), lsb - 1)


def f32_add(a, b):
    with np.errstate(all="ignore"):
        x = np.array([a], dtype=np.uint32).view(np.float32)
        y = np.array([b], dtype=np.uint32).view(np.float32)
        return int((x + y).view(np.uint32)[0])


def output_pixel(m, at, a, b):
    """One output of A^T M A as a fused sum of the nonzero terms."""
    terms = []
    for i, ci in enumerate(at[a]):
        for j, cj in enumerate(at[b]):
            c = ci * cj
            if c:
                terms.append((m[i][j], 1 if c < 0 else 0, abs(c).bit_length() - 1))
    return fsum(terms, FSUM_P, FSUM_G)


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def s2_transform(m, a, b):
    """Exact INT8 stride-2 output (A'^T M A')[a][b] before the division by 4."""
    return sum(AT3[a][i] * m[i][j] * AT3[b][j] for i in range(4) for j in range(4))


def s2_layer(g, d, repeat):
    """Stride-2 F(2x2) psums of an INT8 layer and its direct stride-2 output.

    g holds the 3x3 kernels (blocks, outputs, inputs) and d the 7x7 input
    patches (blocks, tiles, inputs). Each step stands for repeat input blocks
    with the same data. Returns the psums (blocks, phases, tiles, outputs, 16)
    and the direct output (tiles, outputs, 3, 3).
    """
    bt = np.array(BT3, dtype=np.int64)
    gt = np.array(G3X2, dtype=np.int64)
    blocks, tiles = d.shape[0], d.shape[1]
    padded = np.zeros(d.shape[:3] + (8, 8), dtype=np.int64)
    padded[..., :7, :7] = d
    psums = np.zeros((blocks, PHASES, tiles, LANES, GROUPS), dtype=np.int64)
    for phase in range(PHASES):
        p, q = phase // 2, phase % 2
        sub = np.zeros(g.shape[:3] + (2, 2), dtype=np.int64)
        for a in range(2):
            for b in range(2):
                if 2 * a + p <= 2 and 2 * b + q <= 2:
                    sub[..., a, b] = g[..., 2 * a + p, 2 * b + q]
        u = gt @ sub @ gt.T
        v = bt @ padded[..., p::2, q::2] @ bt.T
        assert np.abs(u).max() <= 512 and np.abs(v).max() <= 512
        prod = np.einsum("boixy,btixy->btoxy", u, v)
        psums[:, phase] = repeat * prod.reshape(blocks, tiles, LANES, GROUPS)
    direct = np.zeros((tiles, LANES, 3, 3), dtype=np.int64)
    for y in range(3):
        for x in range(3):
            window = d[:, :, :, 2 * y:2 * y + 3, 2 * x:2 * x + 3]
            direct[:, :, y, x] = repeat * np.einsum("boikl,btikl->to", g, window)
    return psums, direct


# Self-check against the sums worked by hand, then against NumPy: a fused
# sum of two terms is the IEEE sum
def self_check(rng, count):
    failures = 0
    for terms, want in HAND_SUMS:
        got = fsum(terms, FSUM_P, FSUM_G)
        if got != want:
            failures += 1
            print(f"self-check: fsum of {len(terms)} terms from {terms[0][0]:08x} = {got:08x}, by hand {want:08x}")
    for n in range(count):
        a, b = random_fp32(rng, 2, "random" if n % 2 else "specials")
        if is_nan(a) or is_nan(b):
            continue
        got = fsum([(a, 0, 0), (b, 0, 0)], FSUM_P, FSUM_G)
        want = f32_add(a, b)
        if got != want and not (is_nan(got) and is_nan(want)):
            failures += 1
            if failures < 5:
                print(f"self-check: fsum({a:08x}, {b:08x}) = {got:08x}, NumPy {want:08x}")
    return failures


# Value generation
def random_fp32(rng, count, profile, centre=127, spread=12):
    out = []
    for _ in range(count):
        pick = rng.random()
        sign = int(rng.integers(2))
        fraction = int(rng.integers(1 << 23))
        if profile == "specials":
            table = [0.35, 0.5, 0.6, 0.7, 0.8, 0.85, 0.95]
        elif profile == "overflow":
            table = [0.5, 0.55, 0.6, 0.65, 0.67, 0.69, 0.7]
        elif profile == "clean":
            table = [0.9, 0.94, 0.97, 0.998, 0.9985, 0.999, 0.9995]
        else:
            table = [0.85, 0.9, 0.93, 0.96, 0.97, 0.98, 0.99]
        if pick < table[0]:
            exponent = int(np.clip(centre + rng.integers(-spread, spread + 1), 1, 254))
        elif pick < table[1]:
            exponent = 0
        elif pick < table[2]:
            exponent, fraction = 0, 0
        elif pick < table[3]:
            exponent = int(rng.integers(1, 255))
        elif pick < table[4]:
            exponent, fraction = 255, 0
        elif pick < table[5]:
            exponent, fraction = 255, int(rng.integers(1, 1 << 23))
        elif pick < table[6]:
            exponent = int(rng.integers(249, 255))
        else:
            exponent = int(rng.integers(1, 4))
        out.append((sign << 31) | (exponent << 23) | fraction)
    return out


class Builder:
    """Steps, jobs and expected beats of a run of accumulations."""

    def __init__(self, rng):
        self.rng = rng
        self.stim = []
        self.beats = []
        self.acc = [[[[0] * LANES for _ in range(GROUPS)] for _ in range(ROWS)] for _ in range(2)]
        self.touch = [[-RMW_STEPS] * ROWS for _ in range(2)]
        self.steps = 0
        self.count = 0
        self.fp_steps = 0
        self.int_steps = 0
        self.kinds = {}
        self.peaks = []
        self.window = {}

    def idle(self, buffer, last=False, fp16=True):
        self.stim.append(f"S 1 {int(fp16)} {buffer} 0 0 {int(last)} 0 0")
        self.stim.append(" ".join(["0"] * (GROUPS * LANES)))
        self.steps += 1

    def step(self, buffer, row, add, last, ox, oy, values, fp16):
        while self.steps - self.touch[buffer][row] < RMW_STEPS:
            self.idle(buffer, fp16=fp16)
        self.touch[buffer][row] = self.steps
        self.stim.append(f"S 0 {int(fp16)} {buffer} {row} {int(add)} {int(last)} {ox} {oy}")
        self.stim.append(" ".join(f"{v:08x}" for v in values))
        self.steps += 1
        if fp16:
            self.fp_steps += 1
        else:
            self.int_steps += 1
        entry = self.acc[buffer][row]
        for g in range(GROUPS):
            for lane in range(LANES):
                v = values[g * LANES + lane]
                if fp16:
                    entry[g][lane] = f32_add(entry[g][lane], v) if add else v
                else:
                    signed = wrap(v, 32)
                    entry[g][lane] = wrap(entry[g][lane] + signed, ACC_W) if add else signed

    def values(self, profile, buffer, row, add, centre, fp16, index=0, mode=0):
        if not fp16:
            vals = [int(self.rng.integers(1 << 32)) for _ in range(GROUPS * LANES)]
            for k in range(len(vals)):
                if self.rng.random() < 0.1:
                    vals[k] = 0x7FFFFFFF if self.rng.random() < 0.5 else 0x80000000
            return vals
        kind = {"f4": "clean", "f4_stale": "clean", "xform": "specials", "direct": "specials",
                "mixed": "clean"}.get(profile, profile)
        if profile == "window":
            return self.window_values(buffer, row, index, mode)
        if profile == "s2_directed":
            vals = random_fp32(self.rng, GROUPS * LANES, "clean", centre)
            entry = self.acc[buffer][row]
            for g in range(GROUPS):
                for lane in range(LANES):
                    value = directed_s2_value(self.count, index, row, g, lane, entry[g][lane], self.rng)
                    if value is not None:
                        vals[g * LANES + lane] = value
            return vals
        if profile == "s2":
            if self.count % 3 == 2:
                # Near magnitudes, so the transform cancels
                return random_fp32(self.rng, GROUPS * LANES, "clean", centre, 2)
            kind = "specials" if self.count % 3 == 0 else "random"
        if profile == "directed":
            vals = random_fp32(self.rng, GROUPS * LANES, "clean", centre)
            tile, base = (row % ROUND_ROWS, row // ROUND_ROWS * ROUND_ROWS) if mode == MODE_WINO4 else (row, 0)
            entry = self.acc[buffer][row]
            for g in range(GROUPS):
                for lane in range(LANES):
                    value = directed_value(self.count, index, tile, base + g, lane, self.rng)
                    if self.count == 5 and index > 0:
                        value = entry[g][lane] ^ NEG if tile == 0 else NEG
                    elif self.count == 5:
                        value = value if tile == 0 else NEG
                    if value is not None:
                        vals[g * LANES + lane] = value
            return vals
        if profile == "xform" and self.count % 3 != 0:
            # Near magnitudes, so the transform cancels; small ones give subnormal sums
            return random_fp32(self.rng, GROUPS * LANES, "clean", centre, 2)
        vals = random_fp32(self.rng, GROUPS * LANES, kind, centre)
        if add and profile in ("cancel", "random", "f4", "s2"):
            # Cancel some entries exactly, or nearly, to reach zero and tiny sums
            share = 0.5 if profile == "cancel" else 0.1
            entry = self.acc[buffer][row]
            for g in range(GROUPS):
                for lane in range(LANES):
                    if self.rng.random() < share:
                        old = entry[g][lane]
                        near = int(self.rng.integers(-2, 3)) if self.rng.random() < 0.5 else 0
                        if (old >> 23) & 0xFF == 0xFF:
                            continue
                        vals[g * LANES + lane] = ((old ^ 0x80000000) + near) & 0xFFFFFFFF
        return vals

    def window_values(self, buffer, row, index, mode):
        """Write the shaped entries of a tile, then keep them by adding -0."""
        if index > 0:
            return [NEG] * (GROUPS * LANES)
        at, tile, base = (AT4, row % ROUND_ROWS, row // ROUND_ROWS * ROUND_ROWS) if mode == MODE_WINO4 \
            else (AT2, row, 0)
        size = len(at[0])
        key = (self.count, tile)
        if key not in self.window:
            outputs = len(at) ** 2
            self.window[key] = [window_entries((lane + self.count) % WINDOW_CASES, at,
                                               (tile + self.count) % outputs, tile + self.count, self.rng)
                                for lane in range(LANES)]
        vals = random_fp32(self.rng, GROUPS * LANES, "clean")
        for g in range(min(GROUPS, size * size - base)):
            i, j = divmod(base + g, size)
            for lane in range(LANES):
                vals[g * LANES + lane] = self.window[key][lane][i][j]
        return vals

    def accumulation(self, profile, buffer, mode, fp16, tiles, blocks, stride2=False):
        self.stim.append(f"A {buffer} {mode} {int(fp16)} {tiles} {int(stride2)}")
        origin = [(int(self.rng.integers(1 << 13)), int(self.rng.integers(1 << 11)))
                  for _ in range(tiles)]
        centre = int(self.rng.integers(60, 200))
        if self.rng.random() < 0.25:
            centre = int(self.rng.integers(1, 6))
        if fp16 and mode == MODE_WINO4:
            passes = [(ib, r) for ib in range(blocks) for r in range(3)]
        elif mode in (MODE_DIRECT, MODE_DW):
            passes = [(k, 0) for k in range(blocks * 9)]
        elif mode == MODE_WINO2 and stride2:
            passes = [(k, 0) for k in range(blocks * PHASES)]
        else:
            passes = [(k, 0) for k in range(blocks)]
        pad_last = self.rng.random() < 0.2
        order = list(range(tiles))
        for number, (index, rnd) in enumerate(passes):
            for position, t in enumerate(order):
                row = t + ROUND_ROWS * rnd
                add = index > 0
                last = number == len(passes) - 1 and position == tiles - 1 and not pad_last
                ox, oy = origin[t]
                vals = self.values(profile, buffer, row, add, centre, fp16, index, mode)
                self.step(buffer, row, add, last, ox, oy, vals, fp16)
        if pad_last:
            self.idle(buffer, last=True, fp16=fp16)
        self.drain(buffer, mode, fp16, tiles, origin, stride2)
        self.count += 1

    def s2_int_accumulation(self, buffer, tiles, blocks, kind):
        """An INT8 stride-2 layer, expected from its direct stride-2 convolution."""
        self.stim.append(f"A {buffer} {MODE_WINO2} 0 {tiles} 1")
        rng = self.rng
        origin = [(int(rng.integers(1 << 13)), int(rng.integers(1 << 11))) for _ in range(tiles)]
        gshape = (blocks, LANES, LANES, 3, 3)
        dshape = (blocks, tiles, LANES, 7, 7)
        if kind == "random":
            g = rng.integers(-128, 128, gshape)
            d = rng.integers(-128, 128, dshape)
        elif kind == "extreme":
            g = rng.choice([-128, 127], gshape, p=[0.7, 0.3])
            d = rng.choice([-128, 127], dshape)
        else:
            # Weights of -128 on constant inputs give the largest sums of either sign
            g = np.full(gshape, -128)
            d = np.full(dshape, -128)
            d[:, 1::3] = 127
            checker = (np.add.outer(np.arange(7), np.arange(7)) % 2).astype(bool)
            d[:, 2::3, :, checker] = 127
        g = g.astype(np.int64)
        d = d.astype(np.int64)

        # Let each step stand for several input blocks, up to 8,192 input channels
        repeat = 1
        if kind != "random":
            peak = int(np.abs(s2_layer(g, d, 1)[0]).max())
            while 2 * repeat * peak < 1 << 31 and 2 * repeat * blocks * LANES <= 8192:
                repeat *= 2
        psums, direct = s2_layer(g, d, repeat)
        order = [int(t) for t in rng.permutation(tiles)]
        for block in range(blocks):
            for phase in range(PHASES):
                for position, t in enumerate(order):
                    add = block > 0 or phase > 0
                    last = block == blocks - 1 and phase == PHASES - 1 and position == tiles - 1
                    vals = [int(psums[block, phase, t, o, pos]) & 0xFFFFFFFF
                            for pos in range(GROUPS) for o in range(LANES)]
                    self.step(buffer, t, add, last, origin[t][0], origin[t][1], vals, False)
        peak_m = max(abs(v) for t in range(tiles) for row in self.acc[buffer][t] for v in row)
        self.peaks.append((kind, blocks * LANES * repeat, peak_m, int(np.abs(direct).max()),
                           int((direct < 0).sum())))
        expected = [[[[int(direct[t, o, r, c]) for c in range(3)] for r in range(3)] for o in range(LANES)]
                    for t in range(tiles)]
        self.drain(buffer, MODE_WINO2, False, tiles, origin, True, expected)
        self.count += 1

    def s2_bounds_accumulation(self, buffer, tiles, blocks):
        """INT8 stride-2 sums at the accumulator bound, transformed near 2^36.2."""
        self.stim.append(f"A {buffer} {MODE_WINO2} 0 {tiles} 1")
        rng = self.rng
        origin = [(int(rng.integers(1 << 13)), int(rng.integers(1 << 11))) for _ in range(tiles)]
        passes = blocks * PHASES
        top = (1 << 33) - (1 << 14)
        sign11 = [1 if AT3[1][i] * AT3[1][j] >= 0 else -1 for i in range(4) for j in range(4)]
        target = np.zeros((tiles, LANES, GROUPS), dtype=np.int64)
        for t in range(tiles):
            for lane in range(LANES):
                low = rng.integers(0, 1 << 12, GROUPS)
                if lane < 2:
                    signs = np.full(GROUPS, 1 - 2 * lane)
                    mags = top - low
                elif lane < 4:
                    signs = np.array(sign11) * (1 if lane == 2 else -1)
                    mags = top - low
                else:
                    signs = rng.choice([-1, 1], GROUPS)
                    mags = rng.integers(1 << 31, top + 1, GROUPS)
                target[t, lane] = signs * mags
        parts = np.zeros((passes, tiles, LANES, GROUPS), dtype=np.int64)
        base = target // passes
        parts[:] = base
        parts[-1] += target - base * passes
        jitter = rng.integers(-(1 << 9), 1 << 9, (passes - 1, tiles, LANES, GROUPS))
        parts[:-1] += jitter
        parts[-1] -= jitter.sum(axis=0)
        assert np.abs(parts).max() < 1 << 31
        order = [int(t) for t in rng.permutation(tiles)]
        for k in range(passes):
            for position, t in enumerate(order):
                last = k == passes - 1 and position == tiles - 1
                vals = [int(parts[k, t, lane, pos]) & 0xFFFFFFFF for pos in range(GROUPS) for lane in range(LANES)]
                self.step(buffer, t, k > 0, last, origin[t][0], origin[t][1], vals, False)

        # Expected pixels: A'^T M A' as a matrix product, then the arithmetic shift
        at = np.array(AT3, dtype=object)
        expected = []
        peak_y = 0
        remainders = 0
        for t in range(tiles):
            per_lane = []
            for lane in range(LANES):
                m = np.array([[int(target[t, lane, 4 * i + j]) for j in range(4)] for i in range(4)], dtype=object)
                y = at.dot(m).dot(at.T)
                peak_y = max(peak_y, max(abs(v) for v in y.flat))
                remainders += sum(1 for v in y.flat if v < 0 and v % 4)
                per_lane.append([[y[r][c] >> 2 for c in range(3)] for r in range(3)])
            expected.append(per_lane)
        assert peak_y < 1 << 37
        self.peaks.append(("bounds", 0, int(np.abs(target).max()), peak_y, remainders))
        self.drain(buffer, MODE_WINO2, False, tiles, origin, True, expected)
        self.count += 1

    def classify(self, bits):
        exponent = (bits >> 23) & 0xFF
        if exponent == 0xFF:
            kind = "NaN" if bits & 0x7FFFFF else "infinity"
        elif exponent == 0:
            kind = "zero" if bits & 0x7FFFFF == 0 else "subnormal"
            if kind == "zero":
                kind = "-0" if bits >> 31 else "+0"
        else:
            kind = "normal"
        self.kinds[kind] = self.kinds.get(kind, 0) + 1

    def drain(self, buffer, mode, fp16, tiles, origin, stride2=False, expected=None):
        beats = []
        acc = self.acc[buffer]
        for t in range(tiles):
            ox, oy = origin[t]
            if not fp16 and mode == MODE_WINO2 and stride2:
                rows = [[[0] * LANES for _ in range(4)] for _ in range(3)]
                for lane in range(LANES):
                    m = [[acc[t][4 * i + c][lane] for c in range(4)] for i in range(4)]
                    for r in range(3):
                        for c in range(3):
                            y = s2_transform(m, r, c)
                            rows[r][c][lane] = wrap(wrap(y, ACC_W + 2) >> 2, ACC_W)
                            if expected is not None:
                                # The sums stay inside the bound, so nothing wraps
                                if y >> 2 != expected[t][lane][r][c] or not -(1 << 37) <= y < 1 << 37:
                                    sys.exit(f"acc_ref: tile {t} lane {lane} pixel ({r}, {c}): transform {y}, "
                                             f"expected {expected[t][lane][r][c]} times 4")
                                rows[r][c][lane] = expected[t][lane][r][c]
                for r in range(3):
                    beats.append((0, ox, oy + r, 0, rows[r]))
            elif not fp16 and mode == MODE_WINO2:
                data = [[0] * LANES for _ in range(4)]
                for lane in range(LANES):
                    m = [[acc[t][4 * i + c][lane] for c in range(4)] for i in range(4)]
                    for r in range(2):
                        for s in range(2):
                            y = sum(AT2[r][i] * m[i][c] * AT2[s][c] for i in range(4) for c in range(4))
                            data[2 * r + s][lane] = wrap(wrap(y, ACC_W + 2) >> 2, ACC_W)
                beats.append((0, ox, oy, 1, data))
            elif not fp16:
                for k in range(4):
                    data = [[acc[t][4 * k + p][lane] for lane in range(LANES)] for p in range(4)]
                    beats.append((0, ox + 4 * k, oy, 0, data))
            elif mode in DIRECT_MODES:
                for g in range(GROUPS):
                    beats.append((1, ox + g, oy, 0, [acc[t][g][:]] + [[0] * LANES] * 3))
            elif mode == MODE_WINO2 and stride2:
                for dy in range(3):
                    for dx in range(3):
                        px = [output_pixel([[acc[t][4 * i + j][lane] for j in range(4)] for i in range(4)],
                                           AT3, dy, dx) for lane in range(LANES)]
                        beats.append((1, ox + dx, oy + dy, 0, [px] + [[0] * LANES] * 3))
            elif mode == MODE_WINO2:
                for dy in range(2):
                    for dx in range(2):
                        px = [output_pixel([[acc[t][4 * i + j][lane] for j in range(4)] for i in range(4)],
                                           AT2, dy, dx) for lane in range(LANES)]
                        beats.append((1, ox + dx, oy + dy, 0, [px] + [[0] * LANES] * 3))
            else:
                def entry(i, j, lane):
                    p = 6 * i + j
                    return acc[t + ROUND_ROWS * (p // ROUND_ROWS)][p % ROUND_ROWS][lane]

                for wy in range(2):
                    for wx in range(2):
                        for py in range(2):
                            for px_ in range(2):
                                dx, dy = 2 * wx + px_, 2 * wy + py
                                px = [output_pixel([[entry(i, j, lane) for j in range(6)] for i in range(6)],
                                                   AT4, dy, dx) for lane in range(LANES)]
                                beats.append((1, ox + dx, oy + dy, 0, [px] + [[0] * LANES] * 3))
        for n, (fp, x, y, quad, data) in enumerate(beats):
            if fp:
                for value in data[0]:
                    self.classify(value)
            first = int(n == 0)
            last = int(n == len(beats) - 1)
            words = " ".join(f"{v & ((1 << ACC_W) - 1):09x}" for p in range(4) for v in data[p])
            self.beats.append(f"B {self.count} {fp} {x & 0x1FFF} {y & 0x7FF} {quad} {first} {last}")
            self.beats.append(words)


def plan(profile, rng, number):
    """Mode, format, tiles, input blocks and stride flag of accumulation number."""
    fp16 = True
    if profile == "s2_directed":
        tiles, blocks = DIRECTED_S2[number]
        return MODE_WINO2, fp16, tiles, blocks, True
    if profile == "s2":
        # Stride-2 F(2x2) in both formats, among F(2x2) and direct stride 2
        mode, fp16, stride2 = [(MODE_WINO2, True, True), (MODE_WINO2, True, True), (MODE_WINO2, True, False),
                               (MODE_WINO2, False, True), (MODE_DIRECT, True, True),
                               (MODE_WINO2, True, True)][number % 6]
        tiles = int(rng.choice([1, 2, 3, 64, int(rng.integers(1, 65))]))
        blocks = int(rng.integers(1, 3))
        if mode == MODE_DIRECT:
            blocks, tiles = 1, min(tiles, 24)
        return mode, fp16, tiles, blocks, stride2
    return plan_stride1(profile, rng, number) + (False,)


def plan_stride1(profile, rng, number):
    """Mode, format, tiles and input blocks of a stride-1 accumulation."""
    fp16 = True
    if profile in ("f4", "f4_stale"):
        if profile == "f4_stale" and number % 3 == 0:
            mode = [MODE_WINO2, MODE_DIRECT, MODE_CONV1][number // 3 % 3]
        else:
            mode = MODE_WINO4
    elif profile == "direct":
        mode = [MODE_DIRECT, MODE_DW, MODE_CONV1, MODE_MATMUL][number % 4]
    elif profile == "xform":
        mode = [MODE_WINO2, MODE_WINO4][number % 2]
    elif profile == "directed":
        mode, tiles, blocks = DIRECTED[number]
        return mode, fp16, tiles, blocks
    elif profile == "window":
        mode = [MODE_WINO4, MODE_WINO2][number % 2]
        return mode, fp16, 16 if mode == MODE_WINO4 else 20, 1 + number // 2 % 2
    else:
        mode = [MODE_WINO2, MODE_WINO4, MODE_DIRECT, MODE_CONV1, MODE_WINO2, MODE_MATMUL][number % 6]
        if profile == "mixed" and rng.random() < 0.4:
            fp16 = False
            mode = [MODE_WINO2, MODE_DIRECT, MODE_CONV1][int(rng.integers(3))]
    if mode == MODE_WINO4:
        tiles = int(rng.choice([1, 2, 3, 5, 16, 16, int(rng.integers(1, 17))]))
        blocks = 1 if profile == "xform" else int(rng.integers(1, 4))
        if profile == "f4_stale":
            tiles = int(rng.choice([16, 16, int(rng.integers(1, 17))]))
    else:
        tiles = int(rng.choice([1, 2, 3, 64, int(rng.integers(1, 65))]))
        if profile == "xform":
            blocks = 1
        elif mode in (MODE_DIRECT, MODE_DW):
            blocks = 1
            tiles = min(tiles, 24)
        else:
            blocks = int(rng.integers(1, 4))
        if profile == "f4_stale":
            tiles = 64
    return mode, fp16, tiles, blocks


def build(name, out, tag, data_seed=None):
    profile, seed, count = VECTOR_SETS[name]
    rng = np.random.default_rng(seed if data_seed is None else data_seed)
    builder = Builder(rng)
    for n in range(count):
        if profile == "s2_int":
            kind = ["worst", "random", "extreme", "random"][n % 4]
            tiles = int(rng.choice([1, 2, 3, 64, int(rng.integers(1, 65))]))
            blocks = 2 if kind == "worst" else int(rng.integers(1, 4))
            builder.s2_int_accumulation(n % 2, tiles, blocks, kind)
        elif profile == "s2_bounds":
            tiles = int(rng.choice([1, 3, 64, int(rng.integers(1, 65))]))
            builder.s2_bounds_accumulation(n % 2, tiles, int(rng.integers(1, 3)))
        else:
            mode, fp16, tiles, blocks, stride2 = plan(profile, rng, n)
            builder.accumulation(profile, n % 2, mode, fp16, tiles, blocks, stride2)
    base = os.path.join(out, name + (f".{tag}" if tag else ""))
    stim = base + ".stim"
    beats = base + ".beats"
    with open(stim, "w") as handle:
        handle.write("\n".join(builder.stim + ["E"]) + "\n")
    with open(beats, "w") as handle:
        handle.write("\n".join(builder.beats + ["E"]) + "\n")
    used = seed if data_seed is None else data_seed
    print(f"{name}: data seed {used}, {count} accumulations, {builder.fp_steps} FP16 and "
          f"{builder.int_steps} INT8 steps, {len(builder.beats) // 2} beats")
    if builder.kinds:
        print(f"{name}: FP32 outputs " + ", ".join(f"{k} {v}" for k, v in sorted(builder.kinds.items())))
    for kind in sorted({peak[0] for peak in builder.peaks}):
        rows = [peak for peak in builder.peaks if peak[0] == kind]
        peak_m = max(max(row[2] for row in rows), 1)
        peak_y = max(max(row[3] for row in rows), 1)
        negative = sum(row[4] for row in rows)
        if kind == "bounds":
            print(f"{name}: {len(rows)} accumulations at the bound, largest |M| 2^{np.log2(peak_m):.2f}, "
                  f"largest |A'^T M A'| 2^{np.log2(peak_y):.2f}, {negative} negative transforms "
                  f"not divisible by 4")
        else:
            channels = max(row[1] for row in rows)
            print(f"{name}: {len(rows)} {kind} layers of up to {channels} input channels, largest |M| "
                  f"2^{np.log2(peak_m):.2f}, largest |output| 2^{np.log2(peak_y):.2f}, "
                  f"{negative} negative outputs")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True)
    parser.add_argument("--tag", default="", help="added to the file names, so that runs never share files")
    parser.add_argument("--seed", type=int, help="data seed in place of the vector set's own")
    parser.add_argument("names", nargs="*", help="vector sets (default: all)")
    opts = parser.parse_args()
    os.makedirs(opts.out, exist_ok=True)
    print("acc_ref: checking the fused sum against the sums worked by hand and against NumPy float32 addition")
    failures = self_check(np.random.default_rng(1), 20000)
    if failures:
        print(f"acc_ref: FAILED, {failures} self-check mismatches")
        return 1
    for name in opts.names or sorted(VECTOR_SETS):
        build(name, opts.out, opts.tag, opts.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main())
