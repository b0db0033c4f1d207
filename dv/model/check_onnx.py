import argparse
import json
import sys
from pathlib import Path

import numpy as np
import onnx
import onnxruntime
from onnx import TensorProto, helper

import cn_model

OPSET = 13
FP8_OPSET = 21                    # Cast with saturate to the float8 types


def run_graph(nodes, inputs, outputs, feeds, opset=OPSET):
    graph = helper.make_graph(nodes, "check", inputs, outputs)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", opset)])
    model.ir_version = 10 if opset == FP8_OPSET else 8
    onnx.checker.check_model(model)
    options = onnxruntime.SessionOptions()
    options.graph_optimization_level = onnxruntime.GraphOptimizationLevel.ORT_DISABLE_ALL
    session = onnxruntime.InferenceSession(model.SerializeToString(), options, providers=["CPUExecutionProvider"])
    return session.run(None, feeds)[0]


def value(name, dtype, shape):
    return helper.make_tensor_value_info(name, dtype, shape)


# INTEGER ACCUMULATORS

def conv_integer(x_padded, w, stride, dilation, groups):
    """ConvInteger on an input already padded with the layer's pad value.

    The input is offset to uint8 with zero point 128, which leaves x - 128 + 128 = x.
    """
    xu = (x_padded.astype(np.int16) + 128).astype(np.uint8).transpose(0, 3, 1, 2)
    node = helper.make_node("ConvInteger", ["x", "w", "xz"], ["y"], strides=list(stride), dilations=list(dilation),
                            group=groups)
    y = run_graph([node],
                  [value("x", TensorProto.UINT8, xu.shape), value("w", TensorProto.INT8, w.shape),
                   value("xz", TensorProto.UINT8, [])],
                  [value("y", TensorProto.INT32, [None] * len(w.shape))],
                  {"x": xu, "w": w, "xz": np.array(128, dtype=np.uint8)})
    return y.transpose(0, 2, 3, 1)


def matmul_integer(x, w):
    node = helper.make_node("MatMulInteger", ["x", "w"], ["y"])
    wt = np.ascontiguousarray(w.T)
    return run_graph([node], [value("x", TensorProto.INT8, x.shape), value("w", TensorProto.INT8, wt.shape)],
                     [value("y", TensorProto.INT32, [None] * len(w.shape))], {"x": x, "w": wt})


# REQUANTIZED OUTPUTS

def qlinear_conv(x_padded, w, bias, multiplier, shift, zero_point, stride, dilation, groups=1):
    """QLinearConv with w_scale = multiplier / 2**shift per channel, exact in float32."""
    xt = np.ascontiguousarray(x_padded.transpose(0, 3, 1, 2))
    w_scale = (multiplier.astype(np.float64) / 2.0 ** shift).astype(np.float32)
    node = helper.make_node("QLinearConv", ["x", "xs", "xz", "w", "ws", "wz", "ys", "yz", "b"], ["y"],
                            strides=list(stride), dilations=list(dilation), group=groups)
    m = w.shape[0]
    feeds = {"x": xt, "xs": np.array(1.0, np.float32), "xz": np.array(0, np.int8), "w": w,
             "ws": w_scale, "wz": np.zeros(m, np.int8), "ys": np.array(1.0, np.float32),
             "yz": np.array(zero_point, np.int8), "b": bias.astype(np.int32)}
    inputs = [value("x", TensorProto.INT8, xt.shape), value("xs", TensorProto.FLOAT, []),
              value("xz", TensorProto.INT8, []), value("w", TensorProto.INT8, w.shape),
              value("ws", TensorProto.FLOAT, [m]), value("wz", TensorProto.INT8, [m]),
              value("ys", TensorProto.FLOAT, []), value("yz", TensorProto.INT8, []),
              value("b", TensorProto.INT32, [m])]
    y = run_graph([node], inputs, [value("y", TensorProto.INT8, [None] * 4)], feeds)
    return y.transpose(0, 2, 3, 1)


# POOLING

def max_pool(y, pool):
    """MaxPool on int8 NHWC outputs. Its padding never wins, as padded elements are skipped in the PPU."""
    window, stride = pool["window"], pool["stride"]
    top, left = pool.get("pads", (0, 0))
    out_rows, out_cols = pool["out"]
    bottom = max(0, (out_rows - 1) * stride + window - y.shape[1] - top)
    right = max(0, (out_cols - 1) * stride + window - y.shape[2] - left)
    yt = np.ascontiguousarray(y.transpose(0, 3, 1, 2))
    node = helper.make_node("MaxPool", ["x"], ["y"], kernel_shape=[window, window], strides=[stride, stride],
                            pads=[top, left, bottom, right])
    out = run_graph([node], [value("x", TensorProto.INT8, yt.shape)], [value("y", TensorProto.INT8, [None] * 4)],
                    {"x": yt}, 12)
    return out.transpose(0, 2, 3, 1)


# FP8 CONVERSION

FP8_TENSOR_TYPES = {"e4m3": TensorProto.FLOAT8E4M3FN, "e5m2": TensorProto.FLOAT8E5M2}


def cast_fp8(values, kind):
    """FP32 values through a saturating Cast to FP8 and back, as onnxruntime rounds them."""
    nodes = [helper.make_node("Cast", ["x"], ["q"], to=FP8_TENSOR_TYPES[kind], saturate=1),
             helper.make_node("Cast", ["q"], ["y"], to=TensorProto.FLOAT)]
    return run_graph(nodes, [value("x", TensorProto.FLOAT, [None])], [value("y", TensorProto.FLOAT, [None])],
                     {"x": np.ascontiguousarray(values, np.float32).ravel()}, FP8_OPSET)


def same_values(a, b):
    """Equal as floats with the sign of zero, NaN matching NaN."""
    a, b = np.asarray(a, np.float32), np.asarray(b, np.float32)
    both_nan = np.isnan(a) & np.isnan(b)
    return bool(np.all(both_nan | ((a == b) & (np.signbit(a) == np.signbit(b)))))


def check_conversion(tally, label, u, kind):
    """The model's output conversion against onnxruntime on every finite value of u.

    NaN is left out because the model writes 0x7F for it in both formats, which
    onnxruntime does not promise.
    """
    u = np.asarray(u, np.float32).ravel()
    u = u[~np.isnan(u)]
    ours = cn_model.fp8_to_float(cn_model.float_to_fp8(u, kind), kind)
    tally.check(same_values(ours, cast_fp8(u, kind)), f"{label} FP8 output conversion matches onnxruntime Cast "
                                                      f"({u.size} values)")


def conversion_sweep(tally):
    """Every FP8 value, the midpoints between neighbours and values beyond the largest, in both formats."""
    for kind in ("e4m3", "e5m2"):
        values = cn_model.fp8_to_float(np.arange(256, dtype=np.uint8), kind)
        finite = np.unique(values[np.isfinite(values)].astype(np.float64))
        middles = (finite[1:] + finite[:-1]) / 2
        steps = [np.nextafter(middles.astype(np.float32), np.float32(-np.inf)),
                 np.nextafter(middles.astype(np.float32), np.float32(np.inf))]
        sweep = np.concatenate([finite, middles] + steps + [[1e30, -1e30, np.inf, -np.inf, 1e-40, -1e-40]])
        check_conversion(tally, f"{kind} sweep", sweep.astype(np.float32), kind)


def fp8_layer_values(t, kind):
    """The FP32 value each output takes before conversion, from the layer tensors."""
    u = cn_model.fp32_mul(cn_model.fp32_add(t["acc"], cn_model.flush_subnormal(t["bias"])),
                          cn_model.flush_subnormal(t["scale"]))
    low, high = (cn_model.fp8_to_float(b, kind) for b in t["clamp"])
    return np.where(u > high, high, np.where(u < low, low, u))


# CASES

class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, label):
        if condition:
            self.passed += 1
            print(f"PASS {label}")
        else:
            self.failed += 1
            print(f"FAIL {label}")


def check_layer(tally, label, t, layer):
    shape = layer["shape"]
    kind = layer.get("format", "int8")
    if kind in FP8_TENSOR_TYPES:
        check_conversion(tally, label, fp8_layer_values(t, kind), kind)
        return
    zero_point = int(t["zero_point"])
    clamp_min, clamp_max = (int(v) for v in t["clamp"])
    acc = t["acc"]
    y = t["y_block"] if "y_block" in t else t["y"]
    if layer["kind"] in ("conv", "depthwise"):
        groups = cn_model.layer_groups(layer)
        stride = (shape.get("stride", 1),) * 2
        dilation = (shape.get("dilation", 1),) * 2
        x_padded = cn_model.pad_nhwc(t["x"], shape["pads"], int(t["pad_value"])).astype(np.int8)
        w = t["w"]
        reference = conv_integer(x_padded, w, stride, dilation, groups)
        tally.check(np.array_equal(reference, acc), f"{label} ConvInteger accumulators exact")
        rounded = qlinear_conv(x_padded, w, t["bias"], t["multiplier"], t["shift"], zero_point, stride, dilation,
                               groups)
    else:
        x, w = t["x"], t["w"]
        reference = matmul_integer(x, w)
        tally.check(np.array_equal(reference, acc), f"{label} MatMulInteger accumulators exact")
        x4 = x.reshape(x.shape[0], x.shape[1], 1, 1).transpose(0, 2, 3, 1)
        w4 = w.reshape(w.shape[0], w.shape[1], 1, 1)
        rounded = qlinear_conv(x4, w4, t["bias"], t["multiplier"], t["shift"], zero_point, (1, 1), (1, 1))
        rounded = rounded.reshape(y.shape)
    rounded = np.clip(rounded.astype(np.int64), clamp_min, clamp_max)
    difference = np.abs(rounded - y.astype(np.int64)).max()
    exact = np.mean(rounded == y.astype(np.int64))
    tally.check(difference <= 1, f"{label} QLinearConv within one LSB (rounds in float32: "
                                 f"max difference {difference}, {exact:.2%} exact)")
    pool = layer.get("pool")
    if pool and pool["kind"] == "max":
        if max(pool.get("pads", (0, 0))) >= pool["window"]:
            print(f"NOT RUN {label} MaxPool: pads reach the window size, which MaxPool refuses")
        else:
            tally.check(np.array_equal(max_pool(y, pool), t["y"]), f"{label} MaxPool exact")


# LAYER SHAPES
# Shapes the mapper may refuse, checked on the layer model alone so that its
# grouped, strided and odd-sized arithmetic is covered before any case maps.

SWEEP_LAYERS = [
    ("conv", {"H": 6, "W": 7, "C": 32, "M": 16, "R": 3, "S": 3, "groups": 2, "pads": [1, 1, 1, 1]}, "int8"),
    ("conv", {"H": 6, "W": 6, "C": 64, "M": 32, "R": 3, "S": 3, "groups": 4, "pads": [1, 1, 1, 1]}, "int8"),
    ("conv", {"H": 9, "W": 8, "C": 128, "M": 64, "R": 3, "S": 3, "groups": 8, "stride": 2, "pads": [1, 0, 1, 0]},
     "int8"),
    ("conv", {"H": 7, "W": 7, "C": 12, "M": 6, "R": 3, "S": 2, "groups": 3, "dilation": 2, "pads": [2, 2, 1, 1]},
     "int8"),
    ("conv", {"H": 6, "W": 6, "C": 32, "M": 32, "R": 3, "S": 3, "groups": 4, "pads": [1, 1, 1, 1]}, "int4"),
    ("depthwise", {"H": 9, "W": 9, "C": 32, "R": 3, "S": 3, "stride": 2, "pads": [1, 1, 1, 1]}, "int8"),
    ("depthwise", {"H": 10, "W": 12, "C": 16, "R": 3, "S": 3, "stride": 2, "pads": [0, 1, 0, 1]}, "int8"),
    ("depthwise", {"H": 11, "W": 11, "C": 48, "R": 5, "S": 5, "stride": 3, "dilation": 2, "pads": [2, 2, 2, 2]},
     "int8"),
    ("depthwise", {"H": 8, "W": 8, "C": 16, "R": 3, "S": 3, "stride": 2, "pads": [1, 1, 1, 1]}, "int4"),
    ("fc", {"B": 1, "K": 100, "N": 24}, "int8"),
    ("fc", {"B": 5, "K": 37, "N": 40}, "int8"),
    ("fc", {"B": 16, "K": 200, "N": 10}, "int8"),
    ("fc", {"B": 5, "K": 77, "N": 12}, "int4"),
]


def sweep_scale(acc, rng):
    """Multiplier and shift that spread the outputs over the int8 range, with a bias of up to half a sigma."""
    sigma = np.maximum(acc.reshape(-1, acc.shape[-1]).std(axis=0), 1.0)
    shift = np.clip(np.floor(np.log2(32768.0 * sigma / 40.0)), 0, 47).astype(np.int64)
    multiplier = np.clip(np.round(40.0 / sigma * 2.0 ** shift), 1, 65535).astype(np.int64)
    bias = rng.integers(-sigma // 2, sigma // 2 + 1).astype(np.int64)
    return bias, multiplier, shift


def layer_sweep(tally):
    rng = np.random.default_rng(7)
    for kind, shape, number_format in SWEEP_LAYERS:
        layer = {"kind": kind, "shape": shape, "format": number_format,
                 "quant": {"pad_value": int(rng.integers(-4, 5)), "zero_point": int(rng.integers(-3, 4))}}
        t = cn_model.make_format_tensors(layer, rng, sweep_scale)
        label = "sweep " + kind + " " + " ".join(f"{k}={v}" for k, v in shape.items() if k != "pads") \
                + f" {number_format}"
        check_layer(tally, label, t, layer)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True, type=Path)
    args = parser.parse_args()
    tally = Tally()
    conversion_sweep(tally)
    layer_sweep(tally)
    for path in sorted(args.cases.glob("*/tensors.npz")):
        data = np.load(path)
        names = sorted({key.split(".")[0] for key in data.files})
        for name in names:
            t = {key.split(".", 1)[1]: data[key] for key in data.files if key.split(".")[0] == name}
            layer = json.loads(str(t["layer"]))
            check_layer(tally, f"{path.parent.name}/{name}", t, layer)
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 1 if tally.failed or not tally.passed else 0


if __name__ == "__main__":
    sys.exit(main())
