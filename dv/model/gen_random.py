import argparse
import sys
from pathlib import Path

import numpy as np

import cn_hw
import cn_mapper
import gen_cases

LAYERS_PER_CASE = 3
DRAW_ATTEMPTS = 200
MAX_CYCLES = 4000                   # mapper's ideal cycles, so that a case runs in minutes
MAX_TILES = 16


# SHAPES

def draw_quant(rng, padded):
    zero_point = int(rng.integers(-20, 21))
    quant = {"zero_point": zero_point}
    if padded:
        quant["pad_value"] = int(rng.integers(-128, 128))
    if rng.random() < 0.3:
        quant["relu"] = True
    elif rng.random() < 0.5:
        low = int(rng.integers(-128, 0))
        quant["clamp"] = [low, int(rng.integers(max(low, zero_point), 128))]
    return quant


def divisors(n):
    return [d for d in range(1, n + 1) if n % d == 0]


def draw_conv(rng):
    r = int(rng.choice([1, 2, 3, 5]))
    s = r if rng.random() < 0.7 else int(rng.choice([1, 2, 3]))
    stride = int(rng.choice([1, 1, 2, 3, 4]))
    dilation = int(rng.choice([1, 1, 1, 2, 3]))
    pads = [int(rng.integers(0, max(r, s))) for _ in range(4)]
    split = int(rng.choice([1, 1, 2, 4]))
    c = 16 * split * int(rng.integers(1, 3))
    if rng.random() < 0.3:
        m, nodes = int(rng.integers(1, 8)), 1
    else:
        nodes = int(rng.integers(1, 9))
        m = 8 * nodes
    h = int(rng.integers(2, 17))
    w = int(rng.integers(2, 17))
    p_out = (h + pads[0] + pads[1] - (r - 1) * dilation - 1) // stride + 1
    q_out = (w + pads[2] + pads[3] - (s - 1) * dilation - 1) // stride + 1
    if p_out < 1 or q_out < 1:
        return None
    strips = [k for k in divisors(q_out) if q_out // k <= 8 and 2 * ((k - 1) * stride + (s - 1) * dilation + 1) <= 32]
    rows = [k for k in (1, 2) if p_out % k == 0]
    if not strips or not rows:
        return None
    shape = {"H": h, "W": w, "C": c, "M": m, "R": r, "S": s, "stride": stride, "dilation": dilation, "pads": pads}
    mapping = {"nodes": nodes, "rows": int(rng.choice(rows)), "strip": int(rng.choice(strips))}
    if split > 1:
        mapping["c_split"] = split
    return {"kind": "conv", "shape": shape, "quant": draw_quant(rng, True), "mapping": mapping}


def draw_depthwise(rng):
    nodes = int(rng.integers(1, 5))
    r = int(rng.integers(1, 5))
    s = int(rng.integers(1, 5))
    pads = [int(rng.integers(0, max(r, s))) for _ in range(4)]
    h = int(rng.integers(2, 13))
    w = int(rng.integers(2, 13))
    p_out = h + pads[0] + pads[1] - r + 1
    q_out = w + pads[2] + pads[3] - s + 1
    if p_out < 2 or q_out < 1 or p_out % 2:
        return None
    strips = [k for k in divisors(q_out) if q_out // k <= 4 and k + s - 1 <= 15 and r * (k + s - 1) <= 32]
    if not strips:
        return None
    shape = {"H": h, "W": w, "C": 16 * nodes, "R": r, "S": s, "pads": pads}
    return {"kind": "depthwise", "shape": shape, "quant": draw_quant(rng, True),
            "mapping": {"strip": int(rng.choice(strips))}}


def draw_fc(rng):
    batch = int(rng.choice([1, 1, 2, 4, 6, 8, 16]))
    nodes = int(rng.integers(1, 9))
    pes = int(rng.choice([2, 4, 6, 8]))
    k = 16 * int(rng.integers(1, 9))
    n = nodes * pes * 8 * int(rng.integers(1, 4))
    shape = {"B": batch, "K": k, "N": n}
    return {"kind": "fc", "shape": shape, "quant": draw_quant(rng, False), "mapping": {"nodes": nodes, "pes": pes}}


DRAWS = {"conv": draw_conv, "depthwise": draw_depthwise, "fc": draw_fc}


def accepted(layer, rng):
    """Maps the layer on scratch tensors and DRAM; the mapper's refusal means redraw."""
    try:
        tensors = gen_cases.make_tensors(layer, rng)
        mapping = cn_mapper.map_layer("draw", layer, tensors, cn_mapper.DramAllocator(0x100000))
    except (cn_mapper.MappingError, cn_hw.ModelError):
        return False
    return mapping.ideal_cycles <= MAX_CYCLES and mapping.tiles <= MAX_TILES


def draw_layer(rng):
    for _ in range(DRAW_ATTEMPTS):
        kind = str(rng.choice(["conv", "conv", "depthwise", "fc"]))
        layer = DRAWS[kind](rng)
        if layer is not None and accepted(layer, np.random.default_rng(int(rng.integers(1 << 31)))):
            return layer
    raise RuntimeError(f"no legal layer in {DRAW_ATTEMPTS} draws")


# CASES

def draw_case(rng, seed, index):
    layers = {}
    rings = {}
    for k in range(LAYERS_PER_CASE):
        name = f"layer{k}"
        layers[name] = draw_layer(rng)
        rings[name] = int(rng.integers(0, 4))
    latency_min = int(rng.choice([1, 20, 100]))
    script = [
        f"latency {latency_min} {latency_min + int(rng.choice([0, 50, 300]))}",
        f"backpressure {int(rng.choice([0, 10, 30]))}",
        "reg_write 008 1",
    ]
    used = sorted(set(rings.values()))
    script += [f"ring {r} {{ring{r}}} 4" for r in used]
    script += [f"entry {rings[name]} layer {{{name}.desc}} 0 1" for name in layers]
    script += [f"doorbell {r}" for r in used]
    for r in used:
        script += [f"wait_ring {r} 4000000", f"expect_ring_state {r} 0"]
    script += [f"reg_expect 088 {len(layers):x} ffffffff", "check_dram"]
    return {"seed": int(rng.integers(1, 1 << 31)), "layers": layers, "completes": list(layers), "script": script}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=4)
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    print(f"random layers, seed {args.seed}")
    failed = 0
    for index in range(args.cases):
        name = f"random_{args.seed}_{index}"
        try:
            spec = draw_case(rng, args.seed, index)
            _, reports = gen_cases.build_spec(name, spec, args.out,
                                              f"generated by dv/model/gen_random.py --seed {args.seed}, case {index}")
        except (RuntimeError, cn_mapper.MappingError) as error:
            print(f"{name}: {error}")
            failed += 1
            continue
        for layer_name, layer in spec["layers"].items():
            print(f"{name}: {layer_name} {layer['kind']} {layer['shape']} {layer['mapping']} {layer['quant']}")
        for report in reports:
            print(f"{name}: {report}")
    print(f"{args.cases - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
