"""FP16 layers: exact transforms, fused dot products, FP32 accumulation and post-processing."""
import hashlib

import numpy as np

import fp
import polyphase
import spec

DOT_WIDTH, DOT_GUARD = 48, 3
OTX_WIDTH, OTX_GUARD = 24, 3

# Winograd matrices
BT_F2 = np.array([[1, 0, -1, 0], [0, 1, 1, 0], [0, -1, 1, 0], [0, 1, 0, -1]], dtype=np.int64)
AT_F2 = np.array([[1, 1, 1, 0], [0, 1, -1, -1]], dtype=np.int64)
BT_F4 = np.array(
    [
        [4, 0, -5, 0, 1, 0],
        [0, -4, -4, 1, 1, 0],
        [0, 4, -4, -1, 1, 0],
        [0, -2, -1, 2, 1, 0],
        [0, 2, -1, -2, 1, 0],
        [0, 4, 0, -5, 0, 1],
    ],
    dtype=np.int64,
)
AT_F4 = np.array(
    [[1, 1, 1, 1, 1, 0], [0, 1, -1, 2, -2, 0], [0, 1, 1, 4, 4, 0], [0, 1, -1, 8, -8, 1]],
    dtype=np.int64,
)

# F(3x3,2x2) of stride-2 Winograd, with G' times 2
BT_S2 = np.array([[1, 0, -1, 0], [0, 1, 1, 0], [0, -1, 1, 0], [0, -1, 0, 1]], dtype=np.int64)
G2_S2 = np.array([[2, 0], [1, 1], [1, -1], [0, 2]], dtype=np.int64)
AT_S2 = np.array([[1, 1, 1, 0], [0, 1, -1, 0], [0, 1, 1, 1]], dtype=np.int64)

# G of F(2x2) times 2, so the kernel sum is in units of 2^-26
G2_F2 = np.array([[2, 0, 0], [1, 1, 1], [1, -1, 1], [0, 0, 2]], dtype=np.int64)

# G' of F(4x4) in units of 2^-28: 1/4 exactly, and the FP32 values nearest 1/6, 1/12 and 1/24
C6_BITS, C12_BITS, C24_BITS = 0x3E2AAAAB, 0x3DAAAAAB, 0x3D2AAAAB
C24_UNITS = 11184811
G_F4_UNITS = np.array(
    [
        [1 << 26, 0, 0],
        [-4 * C24_UNITS, -4 * C24_UNITS, -4 * C24_UNITS],
        [-4 * C24_UNITS, 4 * C24_UNITS, -4 * C24_UNITS],
        [C24_UNITS, 2 * C24_UNITS, 4 * C24_UNITS],
        [C24_UNITS, -2 * C24_UNITS, 4 * C24_UNITS],
        [0, 0, 1 << 28],
    ],
    dtype=object,
)
G_F4_SHIFT = 28


def tile_shape(mode):
    """Output tile, input tile and matrices of a Winograd mode."""
    if mode == spec.MODE_F2:
        return 2, 4, BT_F2, AT_F2
    return 4, 6, BT_F4, AT_F4


# Exact sums of FP16 values with integer coefficients
def coefficient_masks(left, right):
    """Per output (i, j) and term (k, l): coefficient sign masks of left[i][k] * right[j][l]."""
    coefficient = np.einsum("ik,jl->ijkl", left, right)
    return coefficient, coefficient > 0, coefficient < 0


def exact_transform(values16, left, right, exponent_shift=0):
    """RNE32 of sum over (k, l) of left[i][k] * d[k][l] * right[j][l] for FP16 tiles d [..., K, L].

    Terms with a zero coefficient are not read. exponent_shift scales the integer coefficients by 2^-shift.
    """
    d = fp.split_f16(values16)
    units = np.where(d.sign == 1, -d.m, d.m) << (d.q + 24)
    coefficient, positive, negative = coefficient_masks(left, right)
    total = np.einsum("ijkl,...kl->...ij", coefficient, units)
    read = (positive | negative).astype(np.int64)

    # Specials and zero signs over the terms that are read
    def count(mask_terms, mask_values):
        return np.einsum("ijkl,...kl->...ij", mask_terms.astype(np.int64), mask_values.astype(np.int64))

    nan = count(read, d.nan) > 0
    plus_inf = d.inf & (d.sign == 0)
    minus_inf = d.inf & (d.sign == 1)
    positive_inf = (count(positive, plus_inf) + count(negative, minus_inf)) > 0
    negative_inf = (count(positive, minus_inf) + count(negative, plus_inf)) > 0
    plus_zero = d.zero & (d.sign == 0)
    minus_zero = d.zero & (d.sign == 1)
    negative_zeros = count(positive, minus_zero) + count(negative, plus_zero)
    terms = read.sum(axis=(2, 3))
    all_zero = count(read, ~d.zero) == 0
    all_negative = negative_zeros == terms

    result = fp.rne32(total < 0, np.abs(total), np.full(total.shape, -24 - exponent_shift))
    zero = np.where(all_zero & all_negative, np.float32(-0.0), np.float32(0.0))
    result = np.where(total == 0, zero, result)
    infinity = np.where(negative_inf, np.float32(-np.inf), np.float32(np.inf))
    result = np.where(positive_inf | negative_inf, infinity, result)
    return np.where(nan | (positive_inf & negative_inf), np.float32(np.nan), result).astype(np.float32)


def kernel_transform_f4(weights16):
    """U = RNE32(G' g G'^T), exact rational, for FP16 kernels [..., 3, 3]."""
    d = fp.split_f16(weights16)
    shape = d.m.shape[:-2]
    units = (np.where(d.sign == 1, -d.m, d.m) << (d.q + 24)).astype(object)
    flat = units.reshape(-1, 3, 3)
    g_matrix = G_F4_UNITS
    g_transposed = G_F4_UNITS.T
    totals = np.empty((flat.shape[0], 6, 6), dtype=object)
    for index in range(flat.shape[0]):
        totals[index] = g_matrix.dot(flat[index]).dot(g_transposed)
    to_float = np.frompyfunc(lambda total: fp.rne32_int(total, -24 - 2 * G_F4_SHIFT), 1, 1)
    rounded = to_float(totals).astype(np.float32).reshape(shape + (6, 6))

    # The coefficient pattern of G' is that of the fractions
    pattern = np.sign(np.array([[1, 0, 0], [-1, -1, -1], [-1, 1, -1], [1, 1, 1], [1, -1, 1], [0, 0, 1]]))
    coefficient, positive, negative = coefficient_masks(pattern, pattern)
    read = (positive | negative).astype(np.int64)

    def count(mask_terms, mask_values):
        return np.einsum("ijkl,...kl->...ij", mask_terms.astype(np.int64), mask_values.astype(np.int64))

    nan = count(read, d.nan) > 0
    plus_inf = d.inf & (d.sign == 0)
    minus_inf = d.inf & (d.sign == 1)
    positive_inf = (count(positive, plus_inf) + count(negative, minus_inf)) > 0
    negative_inf = (count(positive, minus_inf) + count(negative, plus_inf)) > 0
    negative_zeros = count(positive, d.zero & (d.sign == 1)) + count(negative, d.zero & (d.sign == 0))
    all_zero = count(read, ~d.zero) == 0
    all_negative = negative_zeros == read.sum(axis=(2, 3))
    exact_zero = np.frompyfunc(lambda total: total == 0, 1, 1)(totals).astype(bool).reshape(shape + (6, 6))

    zero = np.where(all_zero & all_negative, np.float32(-0.0), np.float32(0.0))
    result = np.where(exact_zero, zero, rounded)
    infinity = np.where(negative_inf, np.float32(-np.inf), np.float32(np.inf))
    result = np.where(positive_inf | negative_inf, infinity, result)
    return np.where(nan | (positive_inf & negative_inf), np.float32(np.nan), result).astype(np.float32)


def kernel_transform(mode, weights16):
    if mode == spec.MODE_F2:
        return exact_transform(weights16, G2_F2, G2_F2, exponent_shift=2)
    return kernel_transform_f4(weights16)


def input_transform(mode, tiles16):
    _, _, bt, _ = tile_shape(mode)
    return exact_transform(tiles16, bt, bt)


def output_transform(mode, m):
    """y[a][b] = FSUM(P = 24, G = 3) of AT[a][i] * M[i][j] * AT[b][j] over the nonzero coefficients.

    m holds [..., n, n] FP32 positions; returns [..., t, t].
    """
    return output_transform_with(tile_shape(mode)[3], m)


def output_transform_with(at, m):
    """The output transform of output_transform for a given A^T of signed powers of two."""
    out_tile, in_tile = at.shape
    terms = fp.split_f32(m)
    coefficient = np.einsum("ai,bj->abij", at, at).reshape(out_tile, out_tile, in_tile * in_tile)
    flat = lambda values: values.reshape(values.shape[:-2] + (1, 1, in_tile * in_tile))  # noqa: E731
    sign = flat(terms.sign) ^ (coefficient < 0)
    power = np.where(coefficient != 0, np.log2(np.maximum(np.abs(coefficient), 1)).astype(np.int64), 0)
    read = coefficient != 0
    shaped = np.broadcast_shapes(flat(terms.m).shape, coefficient.shape)
    summed = fp.Terms(
        np.broadcast_to(sign, shaped),
        np.broadcast_to(np.where(read, flat(terms.m), 0), shaped),
        np.broadcast_to(flat(terms.q) + power, shaped),
        np.broadcast_to(flat(terms.nan) & read, shaped),
        np.broadcast_to(flat(terms.inf) & read, shaped),
    )

    # Zero-coefficient terms are left out; they must not vote on the sign of a zero sum
    every_negative_read = np.all(np.where(read, summed.sign == 1, True), axis=-1)
    result = fp.fsum(summed, OTX_WIDTH, OTX_GUARD)
    all_zero = ~np.any(np.where(read, (summed.m != 0) | summed.nan | summed.inf, False), axis=-1)
    zero = np.where(every_negative_read, np.float32(-0.0), np.float32(0.0))
    return np.where(all_zero, zero, result).astype(np.float32)


# Dot products of one pass
def dot(v, u):
    """FSUM(P = 48, G = 3) over the last axis of the products of FP32 operands."""
    return fp.fsum(fp.products(v, u), DOT_WIDTH, DOT_GUARD)


def dot_depthwise(v, u):
    """Depthwise lane: one real product and seven forced +0 products."""
    terms = fp.products(v, u)
    zeros = np.zeros(terms.m.shape + (spec.LANES - 1,), dtype=np.int64)
    joined = fp.Terms(
        np.concatenate([terms.sign[..., None], zeros], axis=-1),
        np.concatenate([terms.m[..., None], zeros], axis=-1),
        np.concatenate([terms.q[..., None], zeros], axis=-1),
        np.concatenate([terms.nan[..., None], zeros.astype(bool)], axis=-1),
        np.concatenate([terms.inf[..., None], zeros.astype(bool)], axis=-1),
    )
    return fp.fsum(joined, DOT_WIDTH, DOT_GUARD)


def accumulate(total, value):
    """First pass writes, every later pass adds with one RNE32 rounding."""
    if total is None:
        return value.astype(np.float32)
    with np.errstate(invalid="ignore", over="ignore"):
        return (total + value).astype(np.float32)


# Layer inputs
def padded_input(desc, x16, rows, cols):
    """FP16 input bits [IB*8, rows, cols] from image row and column -P.

    Pixels outside the image and lanes at or beyond IN_C are +0.
    """
    pad = desc.padding
    out = np.zeros((x16.shape[0], rows, cols), dtype=np.uint16)
    h = max(0, min(x16.shape[1], rows - pad))
    w = max(0, min(x16.shape[2], cols - pad))
    out[:, pad : pad + h, pad : pad + w] = x16[:, :h, :w]
    out[desc.in_c :] = 0
    return out


def lane_weights(desc, w16):
    """FP16 weight bits [OB*8, IB*8, K, K] with lanes at or beyond IN_C (and OUT_C) as +0."""
    k = desc.kernel
    full = np.zeros((desc.ob * spec.LANES, desc.ib * spec.LANES, k, k), dtype=np.uint16)
    full[: desc.out_c, : desc.in_c] = w16
    return full


def sums_direct(desc, x16, w16):
    """FP32 sums M [OB*8, OUT_H, OUT_W] of the direct modes: input blocks ascending, taps 0..8 within each."""
    k, s = desc.kernel, desc.stride
    oh, ow = desc.out_h, desc.out_w
    padded = padded_input(desc, x16, (oh - 1) * s + k, (ow - 1) * s + k)
    lanes = spec.LANES
    if desc.mode == spec.MODE_DEPTHWISE:
        weights = np.zeros((desc.ob * lanes, k, k), dtype=np.uint16)
        weights[: desc.out_c] = w16
        total = None
        for tap in range(k * k):
            ky, kx = divmod(tap, k)
            window = padded[:, ky : ky + (oh - 1) * s + 1 : s, kx : kx + (ow - 1) * s + 1 : s]
            v = fp.f16_to_f32(window[: desc.ob * lanes])
            u = fp.f16_to_f32(weights[:, ky, kx])[:, None, None]
            total = accumulate(total, dot_depthwise(v, u))
        return total
    weights = lane_weights(desc, w16)
    out = np.zeros((desc.ob * lanes, oh, ow), dtype=np.float32)
    for ob in range(desc.ob):
        total = None
        for ib in range(desc.ib):
            for tap in range(k * k):
                ky, kx = divmod(tap, k)
                rows = slice(ky, ky + (oh - 1) * s + 1, s)
                cols = slice(kx, kx + (ow - 1) * s + 1, s)
                v = fp.f16_to_f32(padded[ib * lanes : (ib + 1) * lanes, rows, cols]).transpose(1, 2, 0)[None]
                u = fp.f16_to_f32(weights[ob * lanes : (ob + 1) * lanes, ib * lanes : (ib + 1) * lanes, ky, kx])
                total = accumulate(total, dot(v, u[:, None, None, :]))
        out[ob * lanes : (ob + 1) * lanes] = total
    return out


def winograd_tiles(desc, x16):
    """Input tiles [IB*8, TR, TC, n, n] of a Winograd layer, padding +0."""
    out_tile, in_tile, _, _ = tile_shape(desc.mode)
    tiles_y = -(-desc.out_h // out_tile)
    tiles_x = -(-desc.out_w // out_tile)
    padded = padded_input(desc, x16, tiles_y * out_tile + in_tile - out_tile, tiles_x * out_tile + in_tile - out_tile)
    rows = np.arange(tiles_y)[:, None] * out_tile + np.arange(in_tile)[None, :]
    cols = np.arange(tiles_x)[:, None] * out_tile + np.arange(in_tile)[None, :]
    return padded[:, rows[:, None, :, None], cols[None, :, None, :]]


def sums_winograd(desc, x16, w16):
    """Output-transformed FP32 values [OB*8, OUT_H, OUT_W] of a Winograd layer."""
    out_tile, in_tile, _, _ = tile_shape(desc.mode)
    lanes = spec.LANES
    tiles = winograd_tiles(desc, x16)
    tiles_y, tiles_x = tiles.shape[1], tiles.shape[2]
    v = input_transform(desc.mode, tiles)
    v[desc.in_c :] = 0
    weights = lane_weights(desc, w16)
    u = kernel_transform(desc.mode, weights)
    u[:, desc.in_c :] = 0
    u[desc.out_c :] = 0
    out = np.zeros((desc.ob * lanes, tiles_y * out_tile, tiles_x * out_tile), dtype=np.float32)
    for ob in range(desc.ob):
        total = None
        for ib in range(desc.ib):
            block_v = v[ib * lanes : (ib + 1) * lanes].transpose(1, 2, 3, 4, 0)[None]
            block_u = u[ob * lanes : (ob + 1) * lanes, ib * lanes : (ib + 1) * lanes].transpose(0, 2, 3, 1)
            total = accumulate(total, dot(block_v, block_u[:, None, None]))
        y = output_transform(desc.mode, total)
        y = y.transpose(0, 1, 3, 2, 4).reshape(lanes, tiles_y * out_tile, tiles_x * out_tile)
        out[ob * lanes : (ob + 1) * lanes] = y
    return out[:, : desc.out_h, : desc.out_w]


def s2_kernel_transform(weights16, phase):
    """U = RNE32(G' g_ph G'^T) of FP16 kernels [..., 3, 3]; padding taps of the 2x2 sub-kernel are +0."""
    return exact_transform(polyphase.sub_kernel(weights16, phase), G2_S2, G2_S2, exponent_shift=2)


def s2_input_transform(padded16, tiles_y, tiles_x, phase):
    """V = RNE32(B'^T d B') of the phase tiles [C, TR, TC, 4, 4]; forced zeros are +0."""
    return exact_transform(polyphase.phase_tiles(padded16, tiles_y, tiles_x, phase), BT_S2, BT_S2)


def sums_winograd_s2(desc, x16, w16):
    """Output-transformed FP32 values [OB*8, OUT_H, OUT_W] of a stride-2 Winograd layer.

    Pixels at or beyond the effective image are +0. Passes run input blocks ascending and phases
    0 to 3 within each block.
    """
    lanes = spec.LANES
    tiles_y, tiles_x, rows, cols = polyphase.region_size(desc)
    image = np.zeros_like(x16)
    image[:, : desc.effective_h, : desc.effective_w] = x16[:, : desc.effective_h, : desc.effective_w]
    padded = padded_input(desc, image, rows, cols)
    weights = lane_weights(desc, w16)
    v, u = [], []
    for phase in range(4):
        phase_v = s2_input_transform(padded, tiles_y, tiles_x, phase)
        phase_v[desc.in_c :] = 0
        phase_u = s2_kernel_transform(weights, phase)
        phase_u[:, desc.in_c :] = 0
        phase_u[desc.out_c :] = 0
        v.append(phase_v)
        u.append(phase_u)
    out = np.zeros((desc.ob * lanes, tiles_y * 3, tiles_x * 3), dtype=np.float32)
    for ob in range(desc.ob):
        total = None
        for ib in range(desc.ib):
            for phase in range(4):
                block_v = v[phase][ib * lanes : (ib + 1) * lanes].transpose(1, 2, 3, 4, 0)[None]
                block_u = u[phase][ob * lanes : (ob + 1) * lanes, ib * lanes : (ib + 1) * lanes].transpose(0, 2, 3, 1)
                total = accumulate(total, dot(block_v, block_u[:, None, None]))
        y = output_transform_with(AT_S2, total)
        y = y.transpose(0, 1, 3, 2, 4).reshape(lanes, tiles_y * 3, tiles_x * 3)
        out[ob * lanes : (ob + 1) * lanes] = y
    return out[:, : desc.out_h, : desc.out_w]


# Post-processing and pooling
def split_params(desc, raw):
    data = np.frombuffer(bytes(raw), dtype=np.uint8).reshape(-1, spec.PAR_RECORD_BYTES)[: desc.out_c]
    bias = data[:, 0:4].copy().view("<u4").reshape(-1).view(np.float32)
    scale = data[:, 4:8].copy().view("<u4").reshape(-1).view(np.float32)
    return bias, scale


def scale_and_residual(desc, y, bias, scale, res16=None):
    """Post-processing up to the activation on FP32 [OUT_C, H, W]; returns t."""
    column = (slice(None), None, None)
    with np.errstate(invalid="ignore", over="ignore"):
        t = (y + bias[column]).astype(np.float32)
        t = (t * scale[column]).astype(np.float32)
        if desc.res:
            r = fp.f16_to_f32(res16[: desc.out_c])
            factor = fp.as_f32(np.uint32(desc.fp_res_scale & 0xFFFFFFFF))
            t = (t + (r * factor).astype(np.float32)).astype(np.float32)
    return t


def postprocess(desc, y, bias, scale, res16=None):
    """Steps 1 to 5 on FP32 [OUT_C, H, W]; returns FP16 bits."""
    t = scale_and_residual(desc, y, bias, scale, res16)
    with np.errstate(invalid="ignore", over="ignore"):
        if desc.act in (spec.ACT_RELU, spec.ACT_RELU6):
            t = np.where((t > 0) | np.isnan(t), t, np.float32(0.0)).astype(np.float32)
            if desc.act == spec.ACT_RELU6:
                t = np.where(t > np.float32(6.0), np.float32(6.0), t).astype(np.float32)
        elif desc.act == spec.ACT_LEAKY:
            slope = fp.as_f32(np.uint32(desc.fp_leaky & 0xFFFFFFFF))
            t = np.where(t < 0, (t * slope).astype(np.float32), t).astype(np.float32)
    return fp.f32_to_f16(t)


def pool(desc, out16):
    ph, pw = desc.out_h // 2, desc.out_w // 2
    windows = out16[:, : 2 * ph, : 2 * pw].reshape(out16.shape[0], ph, 2, pw, 2)
    a, b = windows[:, :, 0, :, 0], windows[:, :, 0, :, 1]
    c, d = windows[:, :, 1, :, 0], windows[:, :, 1, :, 1]
    if desc.pool == spec.POOL_MAX:
        stack = np.stack([a, b, c, d])
        values = fp.f16_to_f32(stack)
        nan = np.isnan(values).any(axis=0)

        # Order -0 below +0 by comparing with the sign as a tie-breaker
        key = values.astype(np.float64) + np.where(np.signbit(values) & (values == 0), -1e-300, 0.0)
        best = np.take_along_axis(stack, np.argmax(key, axis=0)[None], axis=0)[0]
        return np.where(nan, np.uint16(fp.FP16_QNAN), best).astype(np.uint16)
    fa, fb, fc, fd = (fp.f16_to_f32(value) for value in (a, b, c, d))
    with np.errstate(invalid="ignore", over="ignore"):
        total = ((fa + fb).astype(np.float32) + (fc + fd).astype(np.float32)).astype(np.float32)
        mean = (total * np.float32(0.25)).astype(np.float32)
    return fp.f32_to_f16(mean)


# The case writer and the block model compute each layer's sums more than once
SUMS_CACHE = {}
SUMS_CACHE_SIZE = 4


def layer_sums(desc, x16, weights_raw):
    """FP32 results of step 4, [OB*8, OUT_H, OUT_W], for the layer's shape and operands."""
    shape = (desc.mode, desc.stride2, desc.pad, desc.in_w, desc.in_h, desc.in_c, desc.out_c)
    inputs = hashlib.sha256(np.ascontiguousarray(x16).tobytes()).hexdigest()
    key = (shape, inputs, hashlib.sha256(bytes(weights_raw)).hexdigest())
    if key not in SUMS_CACHE:
        w16 = split_weights(desc, weights_raw)
        if desc.winograd_s2:
            y = sums_winograd_s2(desc, x16, w16)
        elif desc.mode in spec.WINOGRAD_MODES:
            y = sums_winograd(desc, x16, w16)
        else:
            y = sums_direct(desc, x16, w16)
        if len(SUMS_CACHE) >= SUMS_CACHE_SIZE:
            SUMS_CACHE.pop(next(iter(SUMS_CACHE)))
        SUMS_CACHE[key] = y
    return SUMS_CACHE[key].copy()


def run_fp16(desc, x16, weights_raw, params_raw, res16=None):
    """Output pixel blocks [OB*8, final H, final W] as FP16 bits; lanes at or beyond OUT_C are 0x0000.

    x16 holds every input lane [IB*8, IN_H, IN_W] as FP16 bits; lanes at or beyond IN_C are ignored.
    """
    y = layer_sums(desc, x16, weights_raw)
    bias, scale = split_params(desc, params_raw)
    out = postprocess(desc, y[: desc.out_c], bias, scale, res16)
    if desc.pooled:
        out = pool(desc, out)
    full = np.zeros((desc.ob * spec.LANES,) + out.shape[1:], dtype=np.uint16)
    full[: desc.out_c] = out
    return full


def preactivation(desc, x16, weights_raw, params_raw, res16=None):
    """FP32 values t of the layer's output channels just before the activation."""
    y = layer_sums(desc, x16, weights_raw)
    bias, scale = split_params(desc, params_raw)
    return scale_and_residual(desc, y[: desc.out_c], bias, scale, res16)


def split_weights(desc, raw):
    """FP16 weight bits [OUT_C, IN_C, K, K] (depthwise [C, 3, 3])."""
    data = np.frombuffer(bytes(raw), dtype="<u2").astype(np.uint16)
    ob, ib, lanes = desc.ob, desc.ib, spec.LANES
    half_pair = desc.pair_bytes // 2
    if desc.mode == spec.MODE_DEPTHWISE:
        blocks = data.reshape(ob, half_pair)[:, : lanes * 9].reshape(ob * lanes, 3, 3)
        return blocks[: desc.out_c]
    taps = desc.kernel * desc.kernel
    blocks = data.reshape(ob, ib, lanes, lanes, taps)
    full = blocks.transpose(0, 2, 1, 3, 4).reshape(ob * lanes, ib * lanes, desc.kernel, desc.kernel)
    return full[: desc.out_c, : desc.in_c]
