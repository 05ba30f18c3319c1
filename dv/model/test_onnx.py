"""Model convolution against onnxruntime's ConvInteger and MatMulInteger."""
import numpy as np
import onnx
import onnxruntime
import pytest
from onnx import TensorProto, helper

import layer
import spec
from descriptor import Descriptor


# Run each session on one thread, because the self-checks hold one processor slot
def one_thread():
    options = onnxruntime.SessionOptions()
    options.intra_op_num_threads = 1
    options.inter_op_num_threads = 1
    return options


def run_onnx(op, inputs, attributes, names=("x", "w", "x_zero_point")):
    nodes = [helper.make_node(op, list(names), ["y"], **attributes)]
    graph_inputs = [
        helper.make_tensor_value_info(name, TensorProto.INT8 if value.dtype == np.int8 else TensorProto.UINT8, value.shape)
        for name, value in zip(names, inputs)
    ]
    output = helper.make_tensor_value_info("y", TensorProto.INT32, None)
    graph = helper.make_graph(nodes, "layer", graph_inputs, [output])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    session = onnxruntime.InferenceSession(model.SerializeToString(), one_thread(), providers=["CPUExecutionProvider"])
    return session.run(None, dict(zip(names, inputs)))[0]


def centred_sums(desc, x, w):
    """acc - ZP_IN * wsum, the padded window sum of w * (x - ZP_IN)."""
    acc = layer.layer_acc(desc, x, w)
    return acc - desc.zp_in * layer.weight_sums(desc, w)[:, None, None]


def as_unsigned(values, zero_point):
    """Shift signed INT8 data by 128 so that x - zp is unchanged."""
    return (values + 128).astype(np.uint8), np.array(zero_point + 128, dtype=np.uint8)


def pad_with_zero_point(x, zero_point, pad):
    return np.pad(x, ((0, 0), (pad, pad), (pad, pad)), constant_values=zero_point)


CONV_CASES = [
    dict(mode=spec.MODE_DIRECT, in_w=9, in_h=7, in_c=5, out_c=6, pad=1, zp_in=21),
    dict(mode=spec.MODE_DIRECT, in_w=10, in_h=9, in_c=3, out_c=4, stride2=1, pad=1, zp_in=-60),
    dict(mode=spec.MODE_DIRECT, in_w=6, in_h=5, in_c=16, out_c=8, zp_in=-128),
    dict(mode=spec.MODE_F2, in_w=7, in_h=6, in_c=4, out_c=9, pad=1, zp_in=127),
    dict(mode=spec.MODE_1X1, in_w=5, in_h=4, in_c=20, out_c=3, zp_in=7),
    dict(mode=spec.MODE_1X1, in_w=7, in_h=6, in_c=9, out_c=5, stride2=1, zp_in=-3),
    dict(mode=spec.MODE_DEPTHWISE, in_w=8, in_h=6, in_c=13, out_c=13, pad=1, zp_in=33),
    dict(mode=spec.MODE_DEPTHWISE, in_w=9, in_h=9, in_c=8, out_c=8, stride2=1, pad=1, zp_in=-90),
    dict(mode=spec.MODE_F2, in_w=11, in_h=9, in_c=5, out_c=6, stride2=1, pad=1, zp_in=-128),
    dict(mode=spec.MODE_F2, in_w=12, in_h=10, in_c=19, out_c=9, stride2=1, zp_in=127),
    dict(mode=spec.MODE_F2, in_w=3, in_h=4, in_c=1, out_c=2, stride2=1, zp_in=40),
]


@pytest.mark.parametrize("fields", CONV_CASES)
def test_conv_integer(fields):
    desc = Descriptor(**fields)
    rng = np.random.default_rng(desc.in_w * 7 + desc.in_c)
    x = rng.integers(-128, 128, size=(desc.ib * 8, desc.in_h, desc.in_w))
    k = desc.kernel
    depthwise = desc.mode == spec.MODE_DEPTHWISE
    w = rng.integers(-128, 128, size=(desc.out_c, 1 if depthwise else desc.in_c, k, k)).astype(np.int64)
    model_w = w[:, 0] if depthwise else w

    # Pad explicitly with the zero point, so the reference need not pad at all
    padded = pad_with_zero_point(x[: desc.in_c], desc.zp_in, desc.padding)
    x_u8, zp_u8 = as_unsigned(padded[None], desc.zp_in)
    attributes = dict(strides=[desc.stride, desc.stride], kernel_shape=[k, k])
    if depthwise:
        attributes["group"] = desc.in_c
    expected = run_onnx("ConvInteger", [x_u8, w.astype(np.int8), zp_u8], attributes)[0]
    assert np.array_equal(centred_sums(desc, x, model_w), expected)


def test_matmul_integer():
    desc = Descriptor(mode=spec.MODE_MATMUL, in_w=13, in_h=1, in_c=40, out_c=11, zp_in=-17)
    rng = np.random.default_rng(5)
    x = rng.integers(-128, 128, size=(desc.ib * 8, 1, desc.in_w))
    w = rng.integers(-128, 128, size=(desc.out_c, desc.in_c, 1, 1)).astype(np.int64)
    a_u8, zp_u8 = as_unsigned(x[: desc.in_c, 0].T, desc.zp_in)

    # Unsigned weights with zero point 128, because the u8 by s8 kernel may saturate pairs of products
    b_u8, b_zp = as_unsigned(w[:, :, 0, 0].T, 0)
    names = ("a", "b", "a_zero_point", "b_zero_point")
    expected = run_onnx("MatMulInteger", [a_u8, b_u8, zp_u8, b_zp], {}, names)
    assert np.array_equal(centred_sums(desc, x, w)[:, 0, :], expected.T)


def test_onnx_version_is_known():
    assert onnx.__version__ and onnxruntime.__version__


# FP16 layers against onnxruntime's float16 Conv and MatMul
FP16_CASES = [
    dict(mode=spec.MODE_DIRECT, in_w=9, in_h=7, in_c=5, out_c=6, pad=1),
    dict(mode=spec.MODE_DIRECT, in_w=10, in_h=9, in_c=12, out_c=4, stride2=1, pad=1),
    dict(mode=spec.MODE_F2, in_w=7, in_h=6, in_c=4, out_c=9, pad=1),
    dict(mode=spec.MODE_F2, in_w=8, in_h=8, in_c=64, out_c=8, pad=0),
    dict(mode=spec.MODE_F4, in_w=11, in_h=9, in_c=3, out_c=5, pad=1),
    dict(mode=spec.MODE_F4, in_w=9, in_h=10, in_c=64, out_c=8, pad=1),
    dict(mode=spec.MODE_DEPTHWISE, in_w=8, in_h=6, in_c=13, out_c=13, pad=1),
    dict(mode=spec.MODE_DEPTHWISE, in_w=9, in_h=9, in_c=8, out_c=8, stride2=1, pad=1),
    dict(mode=spec.MODE_1X1, in_w=5, in_h=4, in_c=20, out_c=3),
    dict(mode=spec.MODE_1X1, in_w=7, in_h=6, in_c=9, out_c=5, stride2=1),
    dict(mode=spec.MODE_F2, in_w=11, in_h=9, in_c=3, out_c=5, stride2=1, pad=1),
    dict(mode=spec.MODE_F2, in_w=12, in_h=14, in_c=64, out_c=8, stride2=1),
    dict(mode=spec.MODE_F2, in_w=9, in_h=8, in_c=1, out_c=4, stride2=1, pad=1),
]

# Bound on |model - onnxruntime|, in units of the sum of |x * w| over the receptive field, on top of one FP16 ulp
FP16_CROSS_BOUND = 2.0**-14


def run_onnx_fp16(op, inputs, attributes, names):
    nodes = [helper.make_node(op, list(names), ["y"], **attributes)]
    graph_inputs = [
        helper.make_tensor_value_info(name, TensorProto.FLOAT16, value.shape) for name, value in zip(names, inputs)
    ]
    output = helper.make_tensor_value_info("y", TensorProto.FLOAT16, None)
    graph = helper.make_graph(nodes, "layer", graph_inputs, [output])
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    session = onnxruntime.InferenceSession(model.SerializeToString(), one_thread(), providers=["CPUExecutionProvider"])
    return session.run(None, dict(zip(names, inputs)))[0]


def fp16_operands(desc, seed):
    rng = np.random.default_rng(seed)
    x = rng.uniform(-1, 1, size=(desc.ib * 8, desc.in_h, desc.in_w)).astype(np.float16)
    shape = (desc.out_c, 1 if desc.mode == spec.MODE_DEPTHWISE else desc.in_c, desc.kernel, desc.kernel)
    w = rng.uniform(-1, 1, size=shape).astype(np.float16)
    return x, w


def fp16_model(desc, x, w):
    """Model output with bias +0, scale 1 and no activation, as FP16 values [OUT_C, OUT_H, OUT_W]."""
    import test_fp

    weights = w[:, 0] if desc.mode == spec.MODE_DEPTHWISE else w
    raw = test_fp.weight_bytes(desc, weights.view(np.uint16))
    params = test_fp.param_bytes(np.zeros(desc.ob * 8), np.ones(desc.ob * 8))
    out = layer.run_layer(desc, x.view(np.uint16), raw, params)
    return out[: desc.out_c].view(np.float16)


def check_within_bound(desc, model, expected, x, w):
    # Sum of |x * w| over each output's receptive field, exactly in units of 2^-48
    weights = np.abs(w.astype(np.float64))
    weights = weights[:, 0] if desc.mode == spec.MODE_DEPTHWISE else weights
    inputs = (np.abs(x.astype(np.float64)) * 2**24).astype(np.int64)
    scale = layer.conv_acc(desc, inputs, (weights * 2**24).astype(np.int64)) / 2.0**48
    ulp = np.spacing(np.maximum(np.abs(model), np.abs(expected)).astype(np.float16)).astype(np.float64)
    difference = np.abs(model.astype(np.float64) - expected.astype(np.float64))
    assert np.all(difference <= ulp + FP16_CROSS_BOUND * scale), float(np.max((difference - ulp) / scale))


@pytest.mark.parametrize("fields", FP16_CASES)
def test_fp16_conv(fields):
    desc = Descriptor(fmt=spec.FMT_FP16, **fields)
    x, w = fp16_operands(desc, desc.in_w * 11 + desc.in_c + desc.mode)
    model = fp16_model(desc, x, w)
    pad = desc.padding
    attributes = dict(strides=[desc.stride, desc.stride], kernel_shape=[desc.kernel, desc.kernel], pads=[pad] * 4)
    if desc.mode == spec.MODE_DEPTHWISE:
        attributes["group"] = desc.in_c
    expected = run_onnx_fp16("Conv", [x[None, : desc.in_c], w], attributes, ("x", "w"))[0]
    assert expected.shape == model.shape
    check_within_bound(desc, model, expected, x[: desc.in_c], w)


def test_fp16_matmul():
    desc = Descriptor(mode=spec.MODE_MATMUL, fmt=spec.FMT_FP16, in_w=13, in_h=1, in_c=40, out_c=11)
    x, w = fp16_operands(desc, 77)
    model = fp16_model(desc, x, w)
    expected = run_onnx_fp16("MatMul", [x[: desc.in_c, 0].T.copy(), w[:, :, 0, 0].T.copy()], {}, ("a", "b"))
    check_within_bound(desc, model, expected.T[:, None, :], x[: desc.in_c], w)
