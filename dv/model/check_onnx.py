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


def run_graph(nodes, inputs, outputs, feeds):
    graph = helper.make_graph(nodes, "check", inputs, outputs)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", OPSET)])
    model.ir_version = 8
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
    zero_point = int(t["zero_point"])
    clamp_min, clamp_max = (int(v) for v in t["clamp"])
    acc = t["acc"]
    y = t["y"]
    if layer["kind"] in ("conv", "depthwise"):
        groups = shape["C"] if layer["kind"] == "depthwise" else 1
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True, type=Path)
    args = parser.parse_args()
    tally = Tally()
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
