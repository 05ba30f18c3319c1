"""Plain-loop FP16 layer in exact rationals, used by the self-checks."""
import math
from fractions import Fraction

import numpy as np

import spec

NAN = "nan"


# Values are Fraction, NAN, or (sign, "inf"); zeros are (sign, 0)
def from_f32(value):
    value = np.float32(value)
    if np.isnan(value):
        return NAN
    sign = int(np.signbit(value))
    if np.isinf(value):
        return (sign, "inf")
    if value == 0:
        return (sign, 0)
    return Fraction(float(value))


def from_f16(bits):
    return from_f32(np.uint16(bits).view(np.float16).astype(np.float32))


def is_zero(value):
    return isinstance(value, tuple) and value[1] == 0


def is_inf(value):
    return isinstance(value, tuple) and value[1] == "inf"


def sign_of(value):
    if isinstance(value, tuple):
        return value[0]
    return int(value < 0)


def round_binary(value, digits, min_lsb, max_exponent):
    """RNE of a nonzero rational to digits significant bits; returns a Fraction or an infinity."""
    magnitude = abs(value)
    exponent = math.floor(math.log2(magnitude.numerator)) - math.floor(math.log2(magnitude.denominator)) + 1
    while Fraction(2) ** exponent <= magnitude:
        exponent += 1
    while Fraction(2) ** (exponent - 1) > magnitude:
        exponent -= 1
    lsb = max(exponent - digits, min_lsb)
    scaled = magnitude / Fraction(2) ** lsb
    whole = scaled.numerator // scaled.denominator
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2):
        whole += 1
    result = whole * Fraction(2) ** lsb
    sign = int(value < 0)
    if result >= Fraction(2) ** max_exponent:
        return (sign, "inf")
    if result == 0:
        return (sign, 0)
    return -result if sign else result


def rne32(value):
    return round_binary(value, 24, -149, 128)


def rne16(value):
    return round_binary(value, 11, -24, 16)


def to_f32(value):
    if value == NAN:
        return np.float32(np.nan)
    if is_inf(value):
        return np.float32(-np.inf if value[0] else np.inf)
    if is_zero(value):
        return np.float32(-0.0 if value[0] else 0.0)
    return np.float32(float(value))


def f16_bits(value):
    if value == NAN:
        return 0x7E00
    if is_inf(value):
        return 0xFC00 if value[0] else 0x7C00
    if is_zero(value):
        return 0x8000 if value[0] else 0
    rounded = rne16(value)
    if not isinstance(rounded, Fraction):
        return f16_bits(rounded)
    return int(np.float16(float(rounded)).view(np.uint16))


# IEEE binary32 operations on exact values
def add32(a, b):
    if NAN in (a, b):
        return NAN
    if is_inf(a) and is_inf(b):
        return a if a[0] == b[0] else NAN
    if is_inf(a) or is_inf(b):
        return a if is_inf(a) else b
    if is_zero(a) and is_zero(b):
        return (a[0] & b[0], 0)
    if is_zero(a):
        return b
    if is_zero(b):
        return a
    total = a + b
    return (0, 0) if total == 0 else rne32(total)


def mul32(a, b):
    if NAN in (a, b):
        return NAN
    sign = sign_of(a) ^ sign_of(b)
    if is_inf(a) or is_inf(b):
        return NAN if is_zero(a) or is_zero(b) else (sign, "inf")
    if is_zero(a) or is_zero(b):
        return (sign, 0)
    return rne32(a * b)


def value_of(value):
    return Fraction(0) if is_zero(value) else value


def exact_sum(terms):
    """RNE32 of the exact sum of (coefficient, value) terms with the fused-sum zero and special rules."""
    terms = [(c, v) for c, v in terms if c != 0]
    if any(v == NAN for _, v in terms):
        return NAN
    signs = {sign_of(v) ^ int(c < 0) for c, v in terms if is_inf(v)}
    if len(signs) == 2:
        return NAN
    if signs:
        return (signs.pop(), "inf")
    if all(is_zero(v) for _, v in terms):
        return (int(all(sign_of(v) ^ int(c < 0) for c, v in terms)), 0)
    total = sum(Fraction(c) * value_of(v) for c, v in terms)
    return (0, 0) if total == 0 else rne32(total)


# The fused sum, written from its definition
def fused_sum(terms, width, guard):
    """terms: (sign, m, q) integers or specials; returns an exact value as above."""
    if any(t == NAN for t in terms):
        return NAN
    signs = {t[0] for t in terms if is_inf(t)}
    if len(signs) == 2:
        return NAN
    if signs:
        return (signs.pop(), "inf")
    finite = [t for t in terms if t[1] != 0]
    if not finite:
        return (int(all(t[0] for t in terms)), 0)
    anchor = max(q + width for _, m, q in finite)
    low = anchor - width - guard
    total = 0
    for sign, m, q in finite:
        exact = Fraction(m) * Fraction(2) ** (q - low)
        whole = exact.numerator // exact.denominator
        addend = 2 * whole + (1 if exact != whole else 0)
        total += -addend if sign else addend
    if total == 0:
        return (0, 0)
    return rne32(Fraction(total) * Fraction(2) ** (low - 1))


def encode32(value):
    """(m, q) of a finite nonzero FP32 value: m = 1.f or 0.f as an integer, q = max(e, 1) - 150."""
    magnitude = abs(value)
    if magnitude < Fraction(2) ** -126:
        return int(magnitude * Fraction(2) ** 149), -149
    exponent = 0
    while Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1
    while Fraction(2) ** exponent > magnitude:
        exponent -= 1
    return int(magnitude * Fraction(2) ** (23 - exponent)), exponent - 23


def term_of(value, power=0, negate=False):
    """FP32 value times +-2^power as a fused-sum term (sign, m, q)."""
    if value == NAN:
        return NAN
    if is_inf(value) or is_zero(value):
        return (value[0] ^ int(negate), value[1])
    m, q = encode32(value)
    return (int(value < 0) ^ int(negate), m, q + power)


def product_term(v, u):
    if NAN in (v, u):
        return NAN
    sign = sign_of(v) ^ sign_of(u)
    if is_inf(v) or is_inf(u):
        return NAN if is_zero(v) or is_zero(u) else (sign, "inf")
    if is_zero(v) or is_zero(u):
        return (sign, 0)
    mv, qv = encode32(v)
    mu, qu = encode32(u)
    return (sign, mv * mu, qv + qu)


HALF = Fraction(1, 2)
G_F2 = [[1, 0, 0], [HALF, HALF, HALF], [HALF, -HALF, HALF], [0, 0, 1]]
BT_F2 = [[1, 0, -1, 0], [0, 1, 1, 0], [0, -1, 1, 0], [0, 1, 0, -1]]
AT_F2 = [[1, 1, 1, 0], [0, 1, -1, -1]]
BT_F4 = [
    [4, 0, -5, 0, 1, 0],
    [0, -4, -4, 1, 1, 0],
    [0, 4, -4, -1, 1, 0],
    [0, -2, -1, 2, 1, 0],
    [0, 2, -1, -2, 1, 0],
    [0, 4, 0, -5, 0, 1],
]
AT_F4 = [[1, 1, 1, 1, 1, 0], [0, 1, -1, 2, -2, 0], [0, 1, 1, 4, 4, 0], [0, 1, -1, 8, -8, 1]]
G_S2 = [[1, 0], [HALF, HALF], [HALF, -HALF], [0, 1]]
BT_S2 = [[1, 0, -1, 0], [0, 1, 1, 0], [0, -1, 1, 0], [0, -1, 0, 1]]
AT_S2 = [[1, 1, 1, 0], [0, 1, -1, 0], [0, 1, 1, 1]]


def g_f4():
    c6 = Fraction(float(np.uint32(0x3E2AAAAB).view(np.float32)))
    c12 = Fraction(float(np.uint32(0x3DAAAAAB).view(np.float32)))
    c24 = Fraction(float(np.uint32(0x3D2AAAAB).view(np.float32)))
    return [[Fraction(1, 4), 0, 0], [-c6, -c6, -c6], [-c6, c6, -c6], [c24, c12, c6], [c24, -c12, c6], [0, 0, 1]]


def transform(left, d, right):
    n, m = len(left), len(right)
    return [
        [
            exact_sum(
                [
                    (Fraction(left[i][k]) * Fraction(right[j][l]), d[k][l])
                    for k in range(len(d))
                    for l in range(len(d[0]))
                ]
            )
            for j in range(m)
        ]
        for i in range(n)
    ]


def winograd_s2(desc, x16, w16, y_out):
    """Stride-2 Winograd sums into y_out[o][y][x]: four F(3x3,2x2) phases per input block."""
    p = desc.padding
    oh, ow = desc.out_h, desc.out_w
    lanes = spec.LANES
    width = min(desc.in_w, 2 * ow + 1 - p)
    height = min(desc.in_h, 2 * oh + 1 - p)
    zero = (0, 0)

    def pixel(c, y, x):
        if c >= desc.in_c or y < 0 or x < 0 or y >= height or x >= width:
            return zero
        return from_f16(x16[c][y][x])

    def tap(o, i, ky, kx):
        if i >= desc.in_c or ky > 2 or kx > 2:
            return zero
        return from_f16(w16[o][i][ky][kx])

    kernels = {}
    for o in range(desc.out_c):
        for i in range(desc.ib * lanes):
            for phase in range(4):
                pr, pc = divmod(phase, 2)
                g = [[tap(o, i, 2 * a + pr, 2 * c + pc) for c in range(2)] for a in range(2)]
                kernels[o, i, phase] = transform(G_S2, g, G_S2)
    for ty in range(-(-oh // 3)):
        for tx in range(-(-ow // 3)):
            v = {}
            for i in range(desc.ib * lanes):
                for phase in range(4):
                    pr, pc = divmod(phase, 2)
                    d = [[zero] * 4 for _ in range(4)]
                    for a in range(4 - pr):
                        for c in range(4 - pc):
                            d[a][c] = pixel(i, 6 * ty - p + pr + 2 * a, 6 * tx - p + pc + 2 * c)
                    v[i, phase] = transform(BT_S2, d, BT_S2)
            for o in range(desc.out_c):
                m = [[None] * 4 for _ in range(4)]
                for r in range(4):
                    for c in range(4):
                        total = None
                        for ib in range(desc.ib):
                            for phase in range(4):
                                lane = ib * lanes
                                terms = [
                                    product_term(v[lane + i, phase][r][c], kernels[o, lane + i, phase][r][c])
                                    for i in range(lanes)
                                ]
                                value = fused_sum(terms, 48, 3)
                                total = value if total is None else add32(total, value)
                        m[r][c] = total
                for r in range(3):
                    for c in range(3):
                        terms = []
                        for i in range(4):
                            for j in range(4):
                                coefficient = AT_S2[r][i] * AT_S2[c][j]
                                if coefficient:
                                    terms.append(term_of(m[i][j], 0, coefficient < 0))
                        yy, xx = 3 * ty + r, 3 * tx + c
                        if yy < oh and xx < ow:
                            y_out[o][yy][xx] = fused_sum(terms, 24, 3)


def layer(desc, x16, w16, bias, scale, res16=None):
    """FP16 bits [OUT_C, final H, final W] of a small layer, by plain loops."""
    k, s, p = desc.kernel, desc.stride, desc.padding
    oh, ow = desc.out_h, desc.out_w
    lanes = spec.LANES

    def pixel(c, y, x):
        if c >= desc.in_c or y < 0 or x < 0 or y >= desc.in_h or x >= desc.in_w:
            return (0, 0)
        return from_f16(x16[c][y][x])

    def weight(o, i, ky, kx):
        if i >= desc.in_c:
            return (0, 0)
        if desc.mode == spec.MODE_DEPTHWISE:
            return from_f16(w16[o][ky][kx])
        return from_f16(w16[o][i][ky][kx])

    y_out = [[[None] * ow for _ in range(oh)] for _ in range(desc.out_c)]
    if desc.mode == spec.MODE_F2 and desc.stride2:
        winograd_s2(desc, x16, w16, y_out)
    elif desc.mode in (spec.MODE_F2, spec.MODE_F4):
        t, n = (2, 4) if desc.mode == spec.MODE_F2 else (4, 6)
        bt, at = (BT_F2, AT_F2) if desc.mode == spec.MODE_F2 else (BT_F4, AT_F4)
        g = G_F2 if desc.mode == spec.MODE_F2 else g_f4()
        gt = [list(row) for row in zip(*g)]
        btt = [list(row) for row in zip(*bt)]
        kernels = {}
        for o in range(desc.out_c):
            for i in range(desc.ib * lanes):
                raw = [[weight(o, i, ky, kx) for kx in range(3)] for ky in range(3)]
                kernels[o, i] = transform(g, raw, [list(r) for r in zip(*gt)])
        for ty in range(-(-oh // t)):
            for tx in range(-(-ow // t)):
                v = {}
                for i in range(desc.ib * lanes):
                    d = [[pixel(i, ty * t - p + r, tx * t - p + c) for c in range(n)] for r in range(n)]
                    v[i] = transform(bt, d, [list(r) for r in zip(*btt)])
                for o in range(desc.out_c):
                    m = [[None] * n for _ in range(n)]
                    for a in range(n):
                        for b in range(n):
                            total = None
                            for ib in range(desc.ib):
                                lane = ib * lanes
                                terms = [
                                    product_term(v[lane + i][a][b], kernels[o, lane + i][a][b]) for i in range(lanes)
                                ]
                                value = fused_sum(terms, 48, 3)
                                total = value if total is None else add32(total, value)
                            m[a][b] = total
                    for a in range(t):
                        for b in range(t):
                            terms = []
                            for i in range(n):
                                for j in range(n):
                                    c = at[a][i] * at[b][j]
                                    if c:
                                        terms.append(term_of(m[i][j], int(math.log2(abs(c))), c < 0))
                            yy, xx = ty * t + a, tx * t + b
                            if yy < oh and xx < ow:
                                y_out[o][yy][xx] = fused_sum(terms, 24, 3)
    else:
        for o in range(desc.out_c):
            for yy in range(oh):
                for xx in range(ow):
                    total = None
                    blocks = [o // lanes] if desc.mode == spec.MODE_DEPTHWISE else range(desc.ib)
                    for ib in blocks:
                        for tap in range(k * k):
                            ky, kx = divmod(tap, k)
                            terms = []
                            for i in range(lanes):
                                c = ib * lanes + i
                                if desc.mode == spec.MODE_DEPTHWISE and c != o:
                                    terms.append((0, 0))
                                    continue
                                value = pixel(c, yy * s + ky - p, xx * s + kx - p)
                                terms.append(product_term(value, weight(o, c, ky, kx)))
                            value = fused_sum(terms, 48, 3)
                            total = value if total is None else add32(total, value)
                    y_out[o][yy][xx] = total

    # Post-processing
    out = np.zeros((desc.out_c, oh, ow), dtype=np.uint16)
    leaky = from_f32(np.uint32(desc.fp_leaky).view(np.float32))
    res_scale = from_f32(np.uint32(desc.fp_res_scale).view(np.float32))
    for o in range(desc.out_c):
        for yy in range(oh):
            for xx in range(ow):
                t = add32(y_out[o][yy][xx], from_f32(bias[o]))
                t = mul32(t, from_f32(scale[o]))
                if desc.res:
                    t = add32(t, mul32(from_f16(res16[o][yy][xx]), res_scale))
                if desc.act in (spec.ACT_RELU, spec.ACT_RELU6):
                    positive = t == NAN or (not is_zero(t) and sign_of(t) == 0)
                    t = t if positive else (0, 0)
                    if desc.act == spec.ACT_RELU6 and t != NAN and (is_inf(t) or (not is_zero(t) and t > 6)):
                        t = Fraction(6)
                elif desc.act == spec.ACT_LEAKY:
                    if t != NAN and not is_zero(t) and sign_of(t) == 1:
                        t = mul32(t, leaky)
                out[o, yy, xx] = f16_bits(t)
    if not desc.pooled:
        return out
    pooled = np.zeros((desc.out_c, oh // 2, ow // 2), dtype=np.uint16)
    for o in range(desc.out_c):
        for yy in range(oh // 2):
            for xx in range(ow // 2):
                window = [out[o, 2 * yy + dy, 2 * xx + dx] for dy in (0, 1) for dx in (0, 1)]
                values = [from_f16(bits) for bits in window]
                if desc.pool == spec.POOL_MAX:
                    if NAN in values:
                        pooled[o, yy, xx] = 0x7E00
                        continue

                    def key(value):
                        if is_inf(value):
                            return (-math.inf if value[0] else math.inf, 0)
                        if is_zero(value):
                            return (0, -1 if value[0] else 0)
                        return (value, 0)

                    best = max(range(4), key=lambda index: key(values[index]))
                    pooled[o, yy, xx] = window[best]
                else:
                    total = add32(add32(values[0], values[1]), add32(values[2], values[3]))
                    pooled[o, yy, xx] = f16_bits(mul32(total, Fraction(1, 4)))
    return pooled
