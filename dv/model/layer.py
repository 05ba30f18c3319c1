"""Layer arithmetic: INT8 convolution, post-processing and pooling."""
import numpy as np

import fp_layer
import spec

INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1


def sat32(values):
    return np.clip(values, INT32_MIN, INT32_MAX)


def sat8(values):
    return np.clip(values, -128, 127)


def round_shift(values, shift):
    """(values + round(shift)) >>> shift on object or int arrays."""
    shift = np.asarray(shift, dtype=object)
    bias = np.where(shift > 0, np.left_shift(np.ones_like(shift), np.maximum(shift - 1, 0)), 0)
    return np.right_shift(values + bias, shift)


def split_weights(desc, raw):
    """Raw weight bytes as signed weights [OUT_C, IN_C, K, K] (depthwise [C, K, K])."""
    data = np.frombuffer(bytes(raw), dtype=np.int8).astype(np.int64)
    ob, ib = desc.ob, desc.ib
    lanes = spec.LANES
    if desc.mode == spec.MODE_DEPTHWISE:
        blocks = data.reshape(ob, desc.pair_bytes)[:, : lanes * 9].reshape(ob * lanes, 3, 3)
        return blocks[: desc.out_c]
    taps = desc.kernel * desc.kernel
    blocks = data.reshape(ob, ib, lanes, lanes, taps)
    full = blocks.transpose(0, 2, 1, 3, 4).reshape(ob * lanes, ib * lanes, desc.kernel, desc.kernel)
    return full[: desc.out_c, : desc.in_c]


def split_params(desc, raw):
    """Parameter records of OUT_C channels as (bias, multiplier, shift)."""
    data = np.frombuffer(bytes(raw), dtype=np.uint8).reshape(-1, spec.PAR_RECORD_BYTES)[: desc.out_c]
    bias = data[:, 0:4].copy().view("<i4").reshape(-1).astype(np.int64)
    mult = data[:, 4:8].copy().view("<i4").reshape(-1).astype(np.int64)
    shift = (data[:, 8] & 0x3F).astype(np.int64)
    return bias, mult, shift


def pad_input(desc, x, rows, cols):
    """Input [C, H, W] padded with ZP_IN to rows x cols starting at image row and column -P."""
    pad = desc.padding
    padded = np.full((x.shape[0], rows, cols), desc.zp_in, dtype=np.int64)
    h = min(x.shape[1], rows - pad)
    w = min(x.shape[2], cols - pad)
    padded[:, pad : pad + h, pad : pad + w] = x[:, :h, :w]
    return padded


def conv_acc(desc, x, w):
    """Step 1: direct sum of w * x over the padded input, int64 [OUT_C, OUT_H, OUT_W]."""
    k, s = desc.kernel, desc.stride
    oh, ow = desc.out_h, desc.out_w
    rows = (oh - 1) * s + k
    cols = (ow - 1) * s + k
    padded = pad_input(desc, x[: desc.in_c].astype(np.int64), rows, cols)
    acc = np.zeros((desc.out_c, oh, ow), dtype=np.int64)
    for ky in range(k):
        for kx in range(k):
            window = padded[:, ky : ky + (oh - 1) * s + 1 : s, kx : kx + (ow - 1) * s + 1 : s]
            if desc.mode == spec.MODE_DEPTHWISE:
                acc += w[:, ky, kx][:, None, None] * window
            else:
                acc += np.tensordot(w[:, :, ky, kx], window, axes=([1], [0]))
    return acc


def layer_acc(desc, x, w):
    """Step 1 as the layer's mode computes it; stride-2 Winograd goes through its phase tiles."""
    if desc.winograd_s2:
        # Imported here because winograd takes pad_input from this module
        import winograd

        return winograd.s2_layer_acc(desc, x, w)
    return conv_acc(desc, x, w)


def int8_acc(desc, x, weights_raw):
    """Step 1 and the weight sums of step 2, or of the SPARSE steps, from the raw weight bytes."""
    if desc.sparse:
        if desc.fmt != spec.FMT_INT8 or desc.mode != spec.MODE_F2 or desc.stride2:
            raise ValueError("SPARSE runs in INT8 F(2x2) with stride 1 only")
        # Imported here because sparse takes pad_input from this module
        import sparse

        return sparse.layer_acc(desc, x, weights_raw)
    w = split_weights(desc, weights_raw)
    return layer_acc(desc, x, w), weight_sums(desc, w)


def weight_sums(desc, w):
    if desc.mode == spec.MODE_DEPTHWISE:
        return w.sum(axis=(1, 2))
    return w.sum(axis=(1, 2, 3))


def preactivation_int8(desc, acc, wsum, params, res=None):
    """Steps 2 to 4 on int64 [OUT_C, OUT_H, OUT_W]; returns y before the activation.

    A SPARSE layer's acc and wsum carry the factor of four of its Winograd-domain weights, so its
    correction takes four times the bias and zero-point term and its shift is two places longer.
    """
    bias, mult, shift = params
    column = (slice(None), None, None)
    scale = 4 if desc.sparse else 1
    extra = 2 if desc.sparse else 0
    t = acc.astype(object) - scale * desc.zp_in * wsum.astype(object)[column] + scale * bias.astype(object)[column]
    t = sat32(t)
    y = sat32(round_shift(t * mult.astype(object)[column], shift.astype(object)[column] + extra))
    if desc.res:
        r = (res[: desc.out_c].astype(object) - desc.zp_res) * desc.res_mult
        y = sat32(y + round_shift(r, desc.res_shift))
    return y


def postprocess_int8(desc, acc, wsum, params, res=None):
    """Steps 2 to 6 on int64 [OUT_C, OUT_H, OUT_W]; returns q before pooling."""
    y = preactivation_int8(desc, acc, wsum, params, res)
    if desc.act == spec.ACT_RELU:
        y = np.maximum(y, 0)
    elif desc.act == spec.ACT_RELU6:
        y = np.minimum(np.maximum(y, 0), desc.relu6_max)
    elif desc.act == spec.ACT_LEAKY:
        leaky = sat32(round_shift(y * desc.leaky_mult, desc.leaky_shift))
        y = np.where(y < 0, leaky, y)
    return sat8(y + desc.zp_out).astype(np.int64)


def pool_int8(desc, q):
    ph, pw = desc.out_h // 2, desc.out_w // 2
    windows = q[:, : 2 * ph, : 2 * pw].reshape(q.shape[0], ph, 2, pw, 2)
    if desc.pool == spec.POOL_MAX:
        return windows.max(axis=(2, 4))
    return (windows.sum(axis=(2, 4)) + 2) >> 2


def run_int8(desc, x, weights_raw, params_raw, res=None):
    """Output pixel blocks [OB*8, final H, final W] of an INT8 layer; lanes at or beyond OUT_C are zero.

    x holds every input lane [IB*8, IN_H, IN_W]; lanes at or beyond IN_C are ignored.
    res holds the residual [OB*8, OUT_H, OUT_W] when RES is set.
    """
    acc, wsum = int8_acc(desc, x, weights_raw)
    q = postprocess_int8(desc, acc, wsum, split_params(desc, params_raw), res)
    if desc.pooled:
        q = pool_int8(desc, q)
    out = np.zeros((desc.ob * spec.LANES,) + q.shape[1:], dtype=np.int64)
    out[: desc.out_c] = q
    return out


def below_zero(desc, x, weights_raw, params_raw, res=None):
    """Outputs before pooling whose value before the activation is below zero, where leaky ReLU applies its slope."""
    if desc.fmt == spec.FMT_FP16:
        t = fp_layer.preactivation(desc, x, weights_raw, params_raw, res)
        return int(np.count_nonzero(t < 0))
    acc, wsum = int8_acc(desc, x, weights_raw)
    y = preactivation_int8(desc, acc, wsum, split_params(desc, params_raw), res)
    return int(np.count_nonzero(y < 0))


def run_layer(desc, x, weights_raw, params_raw, res=None):
    """Output of one layer: INT8 values, or FP16 bits (uint16) in an FP16 layer."""
    if desc.fmt == spec.FMT_FP16:
        if desc.sparse:
            raise ValueError("SPARSE runs in INT8 only")
        return fp_layer.run_fp16(desc, x, weights_raw, params_raw, res)
    if desc.mode == spec.MODE_F4:
        raise ValueError("F(4x4) runs in FP16 only")
    return run_int8(desc, x, weights_raw, params_raw, res)
