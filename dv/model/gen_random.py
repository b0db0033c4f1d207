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
PREEMPT_MIN_TILES = 5
PREEMPT_MAX_TILES = 24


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


def draw_format(rng):
    return str(rng.choice(["int8", "int8", "int8", "int4", "e4m3", "e5m2"]))


def draw_fp8_quant(rng, kind):
    """Pad value, clamp and a small share of special operands for an FP8 layer."""
    quant = {"pad_value": int(rng.choice([0x00, 0x80, 0x38, 0xB4]))}
    if rng.random() < 0.4:
        quant["relu"] = True
    if rng.random() < 0.3:
        quant["specials"] = ["negative_zero", "subnormal"] + (["infinity"] if kind == "e5m2" else [])
        quant["share"] = 0.002
    return quant


def with_format(layer, rng, kind):
    """The layer in format kind, its quantization drawn again for FP8."""
    if kind == "int8":
        return layer
    layer["format"] = kind
    if kind in ("e4m3", "e5m2"):
        layer["quant"] = draw_fp8_quant(rng, kind)
    return layer


def divisors(n):
    return [d for d in range(1, n + 1) if n % d == 0]


def draw_conv(rng):
    kind = draw_format(rng)
    lanes = 16 if kind == "int4" else 8
    r = int(rng.choice([1, 2, 3, 5]))
    s = r if rng.random() < 0.7 else int(rng.choice([1, 2, 3]))
    stride = int(rng.choice([1, 1, 2, 3, 4]))
    dilation = int(rng.choice([1, 1, 1, 2, 3]))
    pads = [int(rng.integers(0, max(r, s))) for _ in range(4)]
    split = int(rng.choice([1, 1, 2, 4]))
    # chains of 2 down the columns, of 4 along the rows, or one of 8
    chain, chains = [(1, 0), (1, 0), (2, int(rng.integers(1, 5))), (4, int(rng.integers(1, 3))), (8, 1)][
        int(rng.integers(0, 5))]
    c = 16 * split * chain * int(rng.integers(1, 3))
    if chain > 1:
        nodes = chain * chains
        m = lanes * chains
    elif rng.random() < 0.3:
        m, nodes = int(rng.integers(1, lanes)), 1
    else:
        nodes = int(rng.integers(1, 9))
        m = lanes * nodes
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
    if chain > 1:
        mapping["chain"] = chain
    return with_format({"kind": "conv", "shape": shape, "quant": draw_quant(rng, True), "mapping": mapping}, rng, kind)


def draw_row_stationary(rng):
    kind = str(rng.choice(["int8", "int8", "e4m3", "e5m2"]))
    r = int(rng.choice([1, 2, 3, 4] if kind != "int8" else [1, 2, 3, 4, 5, 7]))
    s = r if rng.random() < 0.7 else int(rng.choice([1, 2, 3]))
    stride = int(rng.choice([1, 1, 2, 3]))
    pads = [int(rng.integers(0, max(r, s))) for _ in range(4)]
    group = 4 if r > 2 else r
    if 3 * stride + group > 15:
        return None
    split = int(rng.choice([1, 1, 2]))
    c = 16 * split * int(rng.integers(1, 3)) if split > 1 or kind != "int8" else int(rng.integers(1, 49))
    if rng.random() < 0.25:
        nodes, blocks, m = 1, 1, int(rng.integers(1, 9))
    else:
        nodes = int(rng.integers(1, 9))
        blocks = int(rng.integers(1, 4 // group + 1))
        m = 8 * blocks * nodes
    p_out = 4 * int(rng.integers(1, 3))
    h = (p_out - 1) * stride + r - pads[0] - pads[1]
    w = int(rng.integers(2, 25))
    q_out = (w + pads[2] + pads[3] - s) // stride + 1
    if h < 1 or q_out < 1:
        return None
    strips = [k for k in divisors(q_out) if k <= 16 and (k - 1) * stride + s <= 16]
    if not strips:
        return None
    shape = {"H": h, "W": w, "C": c, "M": m, "R": r, "S": s, "stride": stride, "pads": pads}
    mapping = {"dataflow": "row stationary", "nodes": nodes, "blocks": blocks, "strip": int(rng.choice(strips))}
    if split > 1:
        mapping["c_split"] = split
    return with_format({"kind": "conv", "shape": shape, "quant": draw_quant(rng, True), "mapping": mapping}, rng, kind)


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
    return with_format({"kind": "depthwise", "shape": shape, "quant": draw_quant(rng, True),
                        "mapping": {"strip": int(rng.choice(strips))}}, rng, draw_format(rng))


def draw_fc(rng):
    kind = draw_format(rng)
    lanes = 16 if kind == "int4" else 8
    batch = int(rng.choice([1, 1, 2, 4, 6, 8, 16]))
    nodes = int(rng.integers(1, 9))
    pes = int(rng.choice([2, 4] if kind == "int4" else [2, 4, 6, 8]))
    k_split = int(rng.choice([1, 1, 2, 4]))
    k = 16 * k_split * int(rng.integers(1, 9))
    n = nodes * pes * lanes * int(rng.integers(1, 4))
    shape = {"B": batch, "K": k, "N": n}
    mapping = {"nodes": nodes, "pes": pes}
    if k_split > 1:
        mapping["k_split"] = k_split
    if kind == "int4" and batch > 8:
        mapping["batch_split"] = 2
    return with_format({"kind": "fc", "shape": shape, "quant": draw_quant(rng, False), "mapping": mapping}, rng, kind)


DRAWS = {"conv": draw_conv, "row stationary": draw_row_stationary, "depthwise": draw_depthwise, "fc": draw_fc}


def trial_mapping(layer, rng):
    """Maps the layer on scratch tensors and DRAM, or None when the mapper refuses it."""
    try:
        tensors = gen_cases.make_tensors(layer, rng)
        return cn_mapper.map_layer("draw", layer, tensors, cn_mapper.DramAllocator(0x100000))
    except (cn_mapper.MappingError, cn_hw.ModelError):
        return None


def accepted(layer, rng):
    mapping = trial_mapping(layer, rng)
    return mapping is not None and mapping.ideal_cycles <= MAX_CYCLES and mapping.tiles <= MAX_TILES


def draw_layer(rng):
    for _ in range(DRAW_ATTEMPTS):
        kind = str(rng.choice(["conv", "conv", "row stationary", "depthwise", "fc"]))
        layer = DRAWS[kind](rng)
        if layer is not None and accepted(layer, np.random.default_rng(int(rng.integers(1 << 31)))):
            return layer
    raise RuntimeError(f"no legal layer in {DRAW_ATTEMPTS} draws")


def draw_preempted(rng):
    """A conv without psums or a fully connected layer with enough tiles to be preempted a few times."""
    for _ in range(DRAW_ATTEMPTS):
        kind = str(rng.choice(["conv", "fc"]))
        layer = DRAWS[kind](rng)
        if layer is None or "c_split" in layer["mapping"] or "k_split" in layer["mapping"]:
            continue
        mapping = trial_mapping(layer, np.random.default_rng(int(rng.integers(1 << 31))))
        if mapping is not None and PREEMPT_MIN_TILES <= mapping.tiles <= PREEMPT_MAX_TILES:
            return layer, mapping
    raise RuntimeError(f"no preemptible layer in {DRAW_ATTEMPTS} draws")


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


# A doorbell of ring 0 lands a random number of cycles after a tile of the ring-3 layer ended, so
# inside the next tile. The ring-3 layer needs a tile after that one, or it completes instead of
# giving way, and a doorbell during its prologue is avoided because that layer may never give way.
def draw_preempt_case(rng):
    low, mapping = draw_preempted(rng)
    urgent = draw_layer(rng)
    tile_cycles = max(mapping.steps_per_tile, mapping.fill_per_tile)
    points = min(3, (mapping.tiles - 2) // 3)
    latency_min = int(rng.choice([1, 20, 100]))
    script = [
        "# not modelled: cn_hw has no preemption, context registers or wait_tile",
        f"latency {latency_min} {latency_min + int(rng.choice([0, 50, 300]))}",
        f"backpressure {int(rng.choice([0, 10, 30]))}",
        "reg_write 008 1",
        "reg_write 178 {save3}",
        "reg_write 17C 0",
        "ring 0 {ring0} 4",
        "ring 3 {ring3} 4",
        "entry 3 layer {low.desc} 0 1",
        "doorbell 3",
    ]
    for k in range(points):
        offset = int(rng.integers(0, tile_cycles))
        script += [
            "wait_ring_state 3 1 400000",
            f"wait_tile end{k} 400000",
            f"wait_until end{k} {offset}",
            "entry 0 layer {urgent.desc} 0 1",
            f"doorbell 0 db{k}",
            "wait_ring_state 3 3 400000",
            "wait_ring 0 4000000",
        ]
    script += [
        "wait_ring 3 4000000",
        "expect_ring_state 3 0",
        "expect_ring_state 0 0",
        "reg_expect 1BC 0 10000",
        f"reg_expect 088 {points + 1:x} ffffffff",
        "check_dram",
    ]
    return {"seed": int(rng.integers(1, 1 << 31)), "buffers": {"save3": 32},
            "layers": {"low": low, "urgent": urgent}, "completes": ["low", "urgent"], "script": script}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, default=4)
    parser.add_argument("--preempt-cases", type=int, default=2)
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
            print(f"{name}: {layer_name} {layer['kind']} {layer.get('format', 'int8')} {layer['shape']} "
                  f"{layer['mapping']} {layer['quant']}")
        for report in reports:
            print(f"{name}: {report}")

    # Preemption cases draw from their own stream, so the layer cases of a seed stay the same.
    preempt_rng = np.random.default_rng([args.seed, 1])
    for index in range(args.preempt_cases):
        name = f"random_preempt_{args.seed}_{index}"
        try:
            spec = draw_preempt_case(preempt_rng)
            _, reports = gen_cases.build_spec(name, spec, args.out,
                                              f"generated by dv/model/gen_random.py --seed {args.seed}, "
                                              f"preemption case {index}")
        except (RuntimeError, cn_mapper.MappingError) as error:
            print(f"{name}: {error}")
            failed += 1
            continue
        for layer_name, layer in spec["layers"].items():
            print(f"{name}: {layer_name} {layer['kind']} {layer.get('format', 'int8')} {layer['shape']} "
                  f"{layer['mapping']} {layer['quant']}")
        for line in spec["script"]:
            if line.startswith("wait_until"):
                print(f"{name}: doorbell {line.split()[2]} cycles after a tile of the low layer ended")
        for report in reports:
            print(f"{name}: {report}")
    total = args.cases + args.preempt_cases
    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
