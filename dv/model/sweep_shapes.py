import argparse
import math
import sys
import time
from pathlib import Path

import numpy as np

import cn_mapper
import cn_model

KNOWN = Path(__file__).resolve().parent.parent / "tests" / "known_refusals.txt"

# UTILIZATION FLOOR
FLOOR = 0.30
FLOOR_CHANNELS = 64
FLOOR_PIXELS = 14
FLOOR_INPUT_CHANNELS = 16

FORMATS = ("int8", "int4", "e4m3", "e5m2")
OUTPUT_BASE = 1 << 36


def log_uniform(rng, low, high):
    return int(round(math.exp(rng.uniform(math.log(low), math.log(high + 0.5)))))


def layer_tensors(layer):
    """Zero tensors of the right shapes. The sweep maps, so no value is computed."""
    shape, fmt = layer["shape"], layer["format"]
    m, c = shape["M"], shape["C"] // shape.get("groups", 1)
    tensors = {"format": fmt, "w": np.zeros((m, c, shape["R"], shape["S"]), np.int8),
               "bias": np.zeros(m, np.int64), "pad_value": 0, "x_addr": 1 << 32, "y_addr": OUTPUT_BASE}
    if fmt in ("e4m3", "e5m2"):
        tensors.update(scale=np.ones(m, np.float32), clamp=[0x80 | 0x7E, 0x7E])
    else:
        tensors.update(multiplier=np.ones(m, np.int64), shift=np.zeros(m, np.int64), zero_point=0,
                       clamp=[-128, 127])
    return tensors


# CONVOLUTION

def conv_output(shape):
    top, bottom, left, right = shape["pads"]
    dilation, stride = shape.get("dilation", 1), shape.get("stride", 1)
    return (cn_model.conv_output_size(shape["H"], shape["R"], stride, dilation, top, bottom),
            cn_model.conv_output_size(shape["W"], shape["S"], stride, dilation, left, right))


def draw_pool(rng, p_out, q_out):
    window, stride = int(rng.choice([2, 3])), int(rng.integers(1, 4))
    pads = [int(rng.integers(0, window)) for _ in range(2)]
    out = [(size + pad - window) // stride + 1 for size, pad in zip((p_out, q_out), pads)]
    if min(out) < 1:
        return None
    return {"kind": str(rng.choice(["max", "avg"])), "window": window, "stride": stride, "pads": pads, "out": out,
            "count_padded": bool(rng.integers(0, 2))}


def draw_conv(rng):
    """A convolution inside the bounds of the Layer shapes section."""
    while True:
        r, s = int(rng.integers(1, 8)), int(rng.integers(1, 8))
        shape = {"H": log_uniform(rng, 1, 2048), "W": log_uniform(rng, 1, 2048),
                 "R": r, "S": s, "stride": int(rng.integers(1, 5)), "dilation": int(rng.choice([1, 1, 1, 2, 3, 4])),
                 "pads": [int(rng.integers(0, r)), int(rng.integers(0, r)), int(rng.integers(0, s)),
                          int(rng.integers(0, s))]}
        groups = int(rng.choice([1, 1, 1, 1, 2, 3, 4, 8]))
        shape["C"] = groups * max(1, log_uniform(rng, 1, 2048) // groups)
        shape["M"] = groups * max(1, log_uniform(rng, 1, 2048) // groups)
        if groups > 1:
            shape["groups"] = groups
        p_out, q_out = conv_output(shape)
        # keep the sweep within its time: a layer above 2^34 MACs or 2^27 weight bytes is drawn again
        macs = p_out * q_out * shape["M"] * shape["C"] // groups * r * s
        if p_out < 1 or q_out < 1 or macs > 1 << 34 or shape["M"] * shape["C"] // groups * r * s > 1 << 27:
            continue
        layer = {"kind": "conv", "shape": shape, "format": str(rng.choice(FORMATS)),
                 "mapping": {"plan": "auto"}}
        if rng.random() < 0.3:
            layer["mapping"]["dataflow"] = "row stationary"
        if rng.random() < 0.25:
            pool = draw_pool(rng, p_out, q_out)
            if pool:
                layer["pool"] = pool
        return layer


def conv_floor(layer):
    shape = layer["shape"]
    p_out, q_out = conv_output(shape)
    return (shape["M"] >= FLOOR_CHANNELS and shape["M"] % 8 == 0 and min(p_out, q_out) >= FLOOR_PIXELS
            and shape.get("groups", 1) == 1 and shape["C"] >= FLOOR_INPUT_CHANNELS)


KINDS = {"conv": (draw_conv, conv_floor)}


def describe(layer):
    shape = layer["shape"]
    text = (f"{layer['kind']} {layer['format']} {shape['H']}x{shape['W']} C={shape['C']} M={shape['M']} "
            f"{shape['R']}x{shape['S']} stride {shape.get('stride', 1)} dilation {shape.get('dilation', 1)} "
            f"pads {shape['pads']} groups {shape.get('groups', 1)}")
    if layer["mapping"].get("dataflow"):
        text += f", {layer['mapping']['dataflow']}"
    if "pool" in layer:
        pool = layer["pool"]
        text += f", {pool['kind']} pool {pool['window']}x{pool['window']} stride {pool['stride']} pads {pool['pads']}"
    return text


def read_known():
    lines = [line.strip() for line in KNOWN.read_text().splitlines()]
    return [line for line in lines if line and not line.startswith("#")]


def known_refusal(message, known):
    """True when every reason of a refusal is listed. The planner joins reasons with semicolons."""
    reasons = message.split(": ", 1)[1] if message.startswith("no ") and ": " in message else message
    return all(any(text in reason for text in known) for reason in reasons.split("; "))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--kinds", default=",".join(KINDS))
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    cn_mapper.COUNT_TRAFFIC = False
    known = read_known()
    passed = failed = refused = 0
    start = time.time()
    for kind in args.kinds.split(","):
        draw, floor_applies = KINDS[kind]
        for index in range(args.count):
            layer = draw(rng)
            label = f"{kind} {index}: {describe(layer)}"
            try:
                mp = cn_mapper.map_layer(f"{kind}{index}", layer, layer_tensors(layer),
                                         cn_mapper.DramAllocator(1 << 40))
            except cn_mapper.MappingError as error:
                if known_refusal(str(error), known):
                    print(f"KNOWN {label}: refused: {error}")
                    refused += 1
                else:
                    print(f"FAIL {label}: refused: {error}")
                    failed += 1
                continue
            utilization = mp.macs / (mp.mac_units * mp.compute_cycles)
            nodes = bin(mp.descriptor.node_mask).count("1")
            if floor_applies(layer) and utilization < FLOOR:
                print(f"FAIL {label}: estimated utilization {utilization:.1%} below the floor of {FLOOR:.0%}")
                failed += 1
                continue
            print(f"PASS {label}: {mp.tiles} tiles on {nodes} nodes, estimated utilization {utilization:.1%}")
            passed += 1
    print(f"sweep took {time.time() - start:.0f} s, {refused} known refusals ({KNOWN.name})")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
