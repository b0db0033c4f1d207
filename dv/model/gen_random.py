import argparse
import sys
from dataclasses import dataclass
from pathlib import Path
from typing import Callable

import numpy as np

import cn_hw
import cn_mapper
import gen_cases
import sweep_depthwise

LAYERS_PER_CASE = 3
DRAW_ATTEMPTS = 200
PROBE_ATTEMPTS = 16                 # per format, for a pending kind
MAX_CYCLES = 4000                   # mapper's ideal cycles, so that a case runs in minutes
MAX_TILES = 16
PREEMPT_MIN_TILES = 5
PREEMPT_MAX_TILES = 24
PREEMPT_HEIGHTS = (10, 41)          # input rows of a pooled layer to be preempted, for enough row tiles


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
    """Pad value, clamp and a small share of special operands, NaN among them, for an FP8 layer.

    Some layers put NaN and infinite input bytes against a share of zero weights, which give -0 products.
    """
    quant = {"pad_value": int(rng.choice([0x00, 0x80, 0x38, 0xB4]))}
    if rng.random() < 0.4:
        quant["relu"] = True
    # One draw decides the specials and NaN among them, so that the layers of a seed keep their shapes.
    specials = rng.random()
    if specials < 0.3:
        quant["specials"] = ["negative_zero", "subnormal"] + (["infinity"] if kind == "e5m2" else [])
        quant["share"] = 0.002
        if specials < 0.15:
            # NaN is one byte among the specials, so the input share is raised to give most such layers a NaN
            # input byte. The weights keep the usual share, because a NaN weight spoils its whole channel.
            quant["specials"].append("nan")
            quant["share"] = 0.006
            quant["weight_share"] = 0.002
        elif specials < 0.22:
            quant["specials"] = ["nan"] + (["infinity"] if kind == "e5m2" else [])
            quant["share"] = 0.004
            quant["weight_specials"] = ["zero", "negative_zero"]
            quant["weight_share"] = 0.05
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


# SHAPES BY MAPPING

INT_AND_FP8 = ("int8", "e4m3", "e5m2")
EVERY_FORMAT = ("int8", "int4", "e4m3", "e5m2")


def lanes_of(number_format):
    return 16 if number_format == "int4" else 8


def draw_window(rng, kernels=(1, 2, 3, 5), strides=(1, 1, 2, 3, 4), dilations=(1, 1, 1, 2, 3)):
    r = int(rng.choice(kernels))
    s = r if rng.random() < 0.7 else int(rng.choice([1, 2, 3]))
    stride = int(rng.choice(strides))
    dilation = int(rng.choice(dilations))
    pads = [int(rng.integers(0, max(r, s))) for _ in range(4)]
    return {"R": r, "S": s, "stride": stride, "dilation": dilation, "pads": pads}


def conv_output(h, w, window):
    top, bottom, left, right = window["pads"]
    p_out = (h + top + bottom - (window["R"] - 1) * window["dilation"] - 1) // window["stride"] + 1
    q_out = (w + left + right - (window["S"] - 1) * window["dilation"] - 1) // window["stride"] + 1
    return p_out, q_out


def conv_strips(q_out, window, number_format):
    """Strips of the weight-stationary mapping that fit the register files."""
    depth = cn_hw.PSUM_DEPTH // 2 if number_format == "int4" else cn_hw.PSUM_DEPTH
    return [k for k in divisors(q_out) if q_out // k <= 8 and k <= depth
            and 2 * ((k - 1) * window["stride"] + (window["S"] - 1) * window["dilation"] + 1) <= cn_hw.IACT_DEPTH]


def conv_layer(rng, number_format, window, c, m, mapping, h=None, w=None, rows=(1, 2), groups=1):
    """A weight-stationary convolution of the given window and channels, or None when no strip fits."""
    h = h or int(rng.integers(2, 13))
    w = w or int(rng.integers(2, 17))
    p_out, q_out = conv_output(h, w, window)
    if p_out < 1 or q_out < 1:
        return None
    strips = conv_strips(q_out, window, number_format)
    row_choices = [k for k in rows if p_out % (k * mapping.get("row_split", 1)) == 0]
    if not strips or not row_choices:
        return None
    shape = {"H": h, "W": w, "C": c, "M": m, **window}
    if groups > 1:
        shape["groups"] = groups
    mapping = {"nodes": 1, "rows": int(rng.choice(row_choices)), "strip": int(rng.choice(strips)), **mapping}
    layer = {"kind": "conv", "shape": shape, "quant": draw_quant(rng, True), "mapping": mapping}
    return with_format(layer, rng, number_format)


def draw_conv(rng, number_format):
    lanes = lanes_of(number_format)
    c = 16 * int(rng.integers(1, 3)) if number_format == "int4" else int(rng.integers(1, 41))
    if rng.random() < 0.3:
        m, nodes = int(rng.integers(1, lanes)), 1
    else:
        nodes = int(rng.integers(1, 9))
        m = lanes * nodes
    return conv_layer(rng, number_format, draw_window(rng), c, m, {"nodes": nodes})


def draw_channel_tiles(rng, number_format):
    split = int(rng.choice([2, 4]))
    nodes = int(rng.integers(1, 5))
    m = lanes_of(number_format) * nodes * int(rng.choice([1, 1, 2]))
    return conv_layer(rng, number_format, draw_window(rng), 16 * split * int(rng.integers(1, 3)), m,
                      {"nodes": nodes, "c_split": split})


def chain_drawer(chain, most_chains):
    """Psum chains of the given length, one to most_chains of them, with or without channel tiles."""
    def draw(rng, number_format):
        chains = int(rng.integers(1, most_chains + 1))
        split = int(rng.choice([1, 1, 2]))
        c = 16 * split * chain * int(rng.integers(1, 3))
        if number_format != "int4" and split == 1 and rng.random() < 0.3:
            c = int(rng.integers(chain, 16 * chain + 1))
        mapping = {"nodes": chain * chains, "chain": chain}
        if split > 1:
            mapping["c_split"] = split
        return conv_layer(rng, number_format, draw_window(rng), c, lanes_of(number_format) * chains, mapping)
    return draw


def draw_chain_interleaved(rng, number_format):
    mapping = {"nodes": 8, "chain": 2, "iact_mode": "interleaved multicast"}
    window = draw_window(rng)
    c = 32 * int(rng.integers(1, 3))
    return conv_layer(rng, number_format, window, c, 4 * lanes_of(number_format), mapping)


def draw_row_split(rng, number_format):
    nodes = int(rng.choice([2, 4, 8]))
    window = draw_window(rng)
    window["pads"][:2] = [0, 0]
    h = int(rng.integers(4, 25))
    return conv_layer(rng, number_format, window, 16 * int(rng.integers(1, 3)), int(rng.integers(1, 9)),
                      {"nodes": nodes, "row_split": nodes}, h=h)


def draw_row_split_two_rows(rng, number_format):
    window = draw_window(rng)
    window["pads"][:2] = [0, 0]
    mapping = {"nodes": 8, "row_split": 4}
    if rng.random() < 0.5:
        mapping["weight_mode"] = "interleaved multicast"
    return conv_layer(rng, number_format, window, 16 * int(rng.integers(1, 3)), 16, mapping, h=int(rng.integers(4, 25)))


def draw_grouped(rng, number_format):
    lanes = lanes_of(number_format)
    groups = int(rng.choice([2, 4, 8]))
    nodes = groups * int(rng.choice([n for n in (1, 2, 4) if groups * n <= 8]))
    c = 16 * groups * int(rng.integers(1, 3))
    return conv_layer(rng, number_format, draw_window(rng), c, lanes * nodes, {"nodes": nodes}, groups=groups)


def draw_grouped_small(rng, number_format):
    groups = int(rng.choice([4, 8]))
    m = lanes_of(number_format) * groups
    return conv_layer(rng, number_format, draw_window(rng), 8 * groups, m, {"nodes": groups}, groups=groups)


def draw_pool(rng, window, stride, pads, h, w):
    pool = {"kind": str(rng.choice(["max", "avg"])), "window": window, "stride": stride}
    if any(pads):
        pool["pads"] = pads
    if pool["kind"] == "avg" and rng.random() < 0.5:
        pool["count_padded"] = True
    out = [(h + 2 * pads[0] - window) // stride + 1, (w + 2 * pads[1] - window) // stride + 1]
    if min(out) < 1:
        return None
    pool["out"] = out
    return pool


def pooled(layer, pool):
    if layer is None or pool is None:
        return None
    layer["pool"] = pool
    return layer


def pooling_drawer(pool_kind, heights=(2, 13)):
    """A convolution with aligned 2 x 2 windows, pooled by pool_kind."""
    def draw(rng, number_format):
        nodes = int(rng.integers(1, 5))
        window = draw_window(rng)
        layer = conv_layer(rng, number_format, window, 16 * int(rng.integers(1, 3)), lanes_of(number_format) * nodes,
                           {"nodes": nodes}, h=int(rng.integers(*heights)), rows=(2,))
        if layer is None:
            return None
        p_out, q_out = conv_output(layer["shape"]["H"], layer["shape"]["W"], window)
        pool = {"kind": pool_kind, "window": 2, "stride": 2, "out": [p_out // 2, q_out // 2]}
        return pooled(layer, pool if q_out >= 2 else None)
    return draw


def pool_across_drawer(heights=(6, 13), rows=(1, 2)):
    """A convolution pooled by 3 x 3 windows that cross row tiles."""
    def draw(rng, number_format):
        nodes = int(rng.integers(1, 5))
        window = draw_window(rng)
        m = lanes_of(number_format) * nodes
        layer = conv_layer(rng, number_format, window, 16, m, {"nodes": nodes}, h=int(rng.integers(*heights)),
                           rows=rows)
        if layer is None:
            return None
        p_out, q_out = conv_output(layer["shape"]["H"], layer["shape"]["W"], window)
        return pooled(layer, draw_pool(rng, 3, int(rng.choice([1, 2])), [1, 1], p_out, q_out))
    return draw


def pool_stride3_drawer(heights=(3, 20)):
    """A convolution pooled by 2 x 2 or 3 x 3 windows at stride 3."""
    def draw(rng, number_format):
        nodes = int(rng.integers(1, 5))
        window = draw_window(rng)
        layer = conv_layer(rng, number_format, window, 16, lanes_of(number_format) * nodes, {"nodes": nodes},
                           h=int(rng.integers(*heights)))
        if layer is None:
            return None
        p_out, q_out = conv_output(layer["shape"]["H"], layer["shape"]["W"], window)
        size = int(rng.choice([2, 3]))
        return pooled(layer, draw_pool(rng, size, 3, [int(rng.integers(0, size)) for _ in range(2)], p_out, q_out))
    return draw


def pool_short_tile_drawer(heights=(1, 16)):
    """A pooled convolution of an odd output height in row tiles of 2, so that its last row tile is short, and
    half the time strips that leave the last one short too."""
    def draw(rng, number_format):
        nodes = int(rng.integers(1, 5))
        window = draw_window(rng)
        layer = conv_layer(rng, number_format, window, 16, lanes_of(number_format) * nodes, {"nodes": nodes},
                           h=int(rng.integers(*heights)), rows=(1,))
        if layer is None:
            return None
        p_out, q_out = conv_output(layer["shape"]["H"], layer["shape"]["W"], window)
        if p_out % 2 == 0:
            return None
        layer["mapping"]["rows"] = 2
        if rng.random() < 0.5:
            depth = cn_hw.PSUM_DEPTH // 2 if number_format == "int4" else cn_hw.PSUM_DEPTH
            span = (window["S"] - 1) * window["dilation"] + 1
            short = [k for k in range(2, depth + 1)
                     if q_out % k and -(-q_out // k) <= 8 and 2 * ((k - 1) * window["stride"] + span) <= 32]
            if short:
                strip = int(rng.choice(short))
                layer["mapping"].update(strip=strip, strip_step=strip)
        size = int(rng.choice([2, 3]))
        pads = [int(rng.integers(0, size)) for _ in range(2)]
        return pooled(layer, draw_pool(rng, size, int(rng.choice([1, 2])), pads, p_out, q_out))
    return draw


def draw_row_split_padded(rng, number_format):
    nodes = int(rng.choice([2, 4, 8]))
    window = draw_window(rng, kernels=(3, 5))
    window["pads"][:2] = [window["R"] // 2] * 2
    return conv_layer(rng, number_format, window, 16, int(rng.integers(1, 9)), {"nodes": nodes, "row_split": nodes},
                      h=int(rng.integers(4, 25)))


def draw_row_stationary(rng, number_format, dilations=(1,)):
    r = int(rng.choice([1, 2, 3, 4, 5, 7]))
    s = r if rng.random() < 0.7 else int(rng.choice([1, 2, 3]))
    stride = int(rng.choice([1, 1, 2, 3]))
    dilation = int(rng.choice(dilations))
    pads = [int(rng.integers(0, max(r, s))) for _ in range(4)]
    group = 4 if r > 2 else r
    if 3 * stride + group > 15:
        return None
    split = int(rng.choice([1, 1, 2]))
    c = 16 * split * int(rng.integers(1, 3)) if split > 1 else int(rng.integers(1, 49))
    if rng.random() < 0.25:
        nodes, blocks, m = 1, 1, int(rng.integers(1, 9))
    else:
        nodes = int(rng.integers(1, 9))
        blocks = int(rng.integers(1, 4 // group + 1))
        m = 8 * blocks * nodes
    p_out = 4 * int(rng.integers(1, 3))
    h = (p_out - 1) * stride + (r - 1) * dilation + 1 - pads[0] - pads[1]
    w = int(rng.integers(2, 25))
    q_out = (w + pads[2] + pads[3] - (s - 1) * dilation - 1) // stride + 1
    if h < 1 or q_out < 1:
        return None
    strips = [k for k in divisors(q_out) if k <= 16 and (k - 1) * stride + (s - 1) * dilation + 1 <= 16]
    if not strips:
        return None
    shape = {"H": h, "W": w, "C": c, "M": m, "R": r, "S": s, "stride": stride, "pads": pads}
    if dilation > 1:
        shape["dilation"] = dilation
    mapping = {"dataflow": "row stationary", "nodes": nodes, "blocks": blocks, "strip": int(rng.choice(strips))}
    if split > 1:
        mapping["c_split"] = split
    layer = {"kind": "conv", "shape": shape, "quant": draw_quant(rng, True), "mapping": mapping}
    return with_format(layer, rng, number_format)


def draw_row_stationary_dilated(rng, number_format):
    return draw_row_stationary(rng, number_format, dilations=(2, 3))


def depthwise_layer(rng, number_format, nodes, stride=1):
    r = int(rng.integers(max(1, stride), 5))
    s = int(rng.integers(1, 5))
    pads = [int(rng.integers(0, max(r, s))) for _ in range(4)]
    h = int(rng.integers(2, 13))
    w = int(rng.integers(2, 13))
    p_out = (h + pads[0] + pads[1] - r) // stride + 1
    q_out = (w + pads[2] + pads[3] - s) // stride + 1
    if p_out < 1 or q_out < 1:
        return None
    strips = [k for k in divisors(q_out) if q_out // k <= 8 and (k - 1) * stride + s <= 15
              and r * ((k - 1) * stride + s) <= cn_hw.IACT_DEPTH]
    if not strips:
        return None
    shape = {"H": h, "W": w, "C": 16 * nodes, "R": r, "S": s, "pads": pads}
    if stride > 1:
        shape["stride"] = stride
    return with_format({"kind": "depthwise", "shape": shape, "quant": draw_quant(rng, True),
                        "mapping": {"strip": int(rng.choice(strips))}}, rng, number_format)


def draw_depthwise(rng, number_format):
    return depthwise_layer(rng, number_format, int(rng.integers(1, 5)), int(rng.choice([1, 1, 2])))


def draw_depthwise_shapes(rng, number_format):
    """A depthwise layer of any channel count, kernel and plane, with channel tiles and overlapping tiles."""
    layer = sweep_depthwise.draw(rng, number_format, size_max=40, channels_max=600)
    layer["quant"] = draw_quant(rng, True)
    return with_format(layer, rng, number_format)


def depthwise_pooling_drawer(pool_kind):
    """A depthwise layer of any channel count and plane up to 40 x 40, pooled by pool_kind, often with short
    bands so that the windows cross row tiles, column blocks and channel tiles."""
    def draw(rng, number_format):
        layer = sweep_depthwise.draw(rng, number_format, size_max=40, channels_max=300)
        shape = layer["shape"]
        top, bottom, left, right = shape["pads"]
        height = (shape["H"] + top + bottom - shape["R"]) // shape["stride"] + 1
        width = (shape["W"] + left + right - shape["S"]) // shape["stride"] + 1
        pool = sweep_depthwise.draw_pool(rng, height, width)
        if pool is None:
            return None
        pool["kind"] = pool_kind
        if pool_kind == "max":
            pool.pop("count_padded", None)
        layer["pool"] = pool
        if rng.random() < 0.5:
            layer["mapping"] = {"band": int(rng.integers(1, 9))}
        layer["quant"] = draw_quant(rng, True)
        return with_format(layer, rng, number_format)
    return draw


def fc_layer(rng, number_format, k_split=1, batch_split=1):
    lanes = lanes_of(number_format)
    most_batch = cn_hw.PSUM_DEPTH // 2 if number_format == "int4" else cn_hw.PSUM_DEPTH
    batch = batch_split * int(rng.choice([b for b in (1, 1, 2, 3, 4, 6, 8, 16) if b <= most_batch]))
    nodes = int(rng.integers(1, 9))
    pes = int(rng.choice([2, 4] if number_format == "int4" else [2, 4, 6, 8]))
    k = 16 * k_split * int(rng.integers(1, 9))
    if number_format != "int4" and k_split == 1 and rng.random() < 0.3:
        k = int(rng.integers(1, 129))
    n = nodes * pes * lanes * int(rng.integers(1, 4))
    if rng.random() < 0.3:
        n = nodes * int(rng.integers(1, pes * lanes))
    mapping = {"nodes": nodes, "pes": pes}
    if k_split > 1:
        mapping["k_split"] = k_split
    if batch_split > 1:
        mapping["batch_split"] = batch_split
    return with_format({"kind": "fc", "shape": {"B": batch, "K": k, "N": n}, "quant": draw_quant(rng, False),
                        "mapping": mapping}, rng, number_format)


def draw_fc(rng, number_format):
    return fc_layer(rng, number_format)


def draw_fc_k_tiles(rng, number_format):
    return fc_layer(rng, number_format, k_split=int(rng.choice([2, 4])))


def draw_fc_batch_tiles(rng, number_format):
    return fc_layer(rng, number_format, batch_split=int(rng.choice([2, 3, 4])))


def next_prime(n):
    n = max(n, 2)
    while any(n % d == 0 for d in range(2, int(n ** 0.5) + 1)):
        n += 1
    return n


def draw_fc_size(rng, most):
    """A log-uniform size up to most, made odd or prime two times in three."""
    size = int(np.exp(rng.uniform(0, np.log(most))))
    return int(rng.choice([size, size | 1, next_prime(size)]))


def draw_fc_any(rng, number_format):
    """Any batch, K and N, the tiles chosen by the mapper."""
    batch = int(rng.integers(1, 17))
    k, n = draw_fc_size(rng, 2048), draw_fc_size(rng, 1024)
    if number_format in ("e4m3", "e5m2") and batch > 1:
        # K padding at batch above 1 would meet the next row's bytes, which may be NaN (review S8)
        k = -(-k // 8) * 8
    return with_format({"kind": "fc", "shape": {"B": batch, "K": k, "N": n}, "quant": draw_quant(rng, False),
                        "mapping": {}}, rng, number_format)


def draw_any_shape(rng, number_format, pooling=False):
    """A convolution of odd or prime size, any channel counts and asymmetric pads, mapped by the planner."""
    r, s = int(rng.integers(1, 6)), int(rng.integers(1, 6))
    window = {"R": r, "S": s, "stride": int(rng.integers(1, 5)), "dilation": int(rng.choice([1, 1, 2, 3])),
              "pads": [int(rng.integers(0, r)), int(rng.integers(0, r)), int(rng.integers(0, s)),
                       int(rng.integers(0, s))]}
    h, w = int(rng.integers(1, 20)), int(rng.integers(1, 40))
    p_out, q_out = conv_output(h, w, window)
    if p_out < 1 or q_out < 1:
        return None
    groups = int(rng.choice([1, 1, 1, 2, 3]))
    c = groups * int(rng.integers(1, 41 // groups + 1))
    m = groups * int(rng.integers(1, 97 // groups + 1))
    shape = {"H": h, "W": w, "C": c, "M": m, **window}
    if groups > 1:
        shape["groups"] = groups
    layer = {"kind": "conv", "shape": shape, "quant": draw_quant(rng, True), "mapping": {"plan": "auto"}}
    if pooling:
        size = int(rng.choice([2, 3]))
        stride = int(rng.integers(1, 3))
        pads = [int(rng.integers(0, size)) for _ in range(2)]
        out = [(n + pad - size) // stride + 1 for n, pad in zip((p_out, q_out), pads)]
        if min(out) < 1:
            return None
        layer["pool"] = {"kind": str(rng.choice(["max", "avg"])), "window": size, "stride": stride, "pads": pads,
                         "out": out}
    return with_format(layer, rng, number_format)


def draw_row_stationary_any(rng, number_format):
    """A row-stationary convolution of odd size, any channel counts, groups and asymmetric pads."""
    r, s = int(rng.integers(1, 8)), int(rng.integers(1, 6))
    window = {"R": r, "S": s, "stride": int(rng.integers(1, 4)), "dilation": int(rng.choice([1, 1, 2])),
              "pads": [int(rng.integers(0, r)), int(rng.integers(0, r)), int(rng.integers(0, s)),
                       int(rng.integers(0, s))]}
    h, w = int(rng.integers(1, 24)), int(rng.integers(1, 40))
    p_out, q_out = conv_output(h, w, window)
    if p_out < 1 or q_out < 1:
        return None
    groups = int(rng.choice([1, 1, 2, 4]))
    c = groups * int(rng.integers(1, 41 // groups + 1))
    m = groups * int(rng.integers(1, 81 // groups + 1))
    shape = {"H": h, "W": w, "C": c, "M": m, **window}
    if groups > 1:
        shape["groups"] = groups
    mapping = {"dataflow": "row stationary", "nodes": int(rng.choice([1, 2, 4, 8])),
               "short": str(rng.choice(["bands", "strips"]))}
    if rng.random() < 0.3:
        mapping["c_split"] = 2
    if r > 4 and rng.random() < 0.5:
        mapping["group"] = 8
    layer = {"kind": "conv", "shape": shape, "quant": draw_quant(rng, True), "mapping": mapping}
    return with_format(layer, rng, number_format)


# MAPPING KINDS
# One entry per mapping the mapper takes: name, layer drawer and formats.
# A pending entry is drawn only once the mapper accepts it.

@dataclass
class MappingKind:
    name: str
    draw: Callable
    formats: tuple
    pending: bool = False


MAPPING_KINDS = [
    MappingKind("conv weight stationary", draw_conv, EVERY_FORMAT),
    MappingKind("conv channel tiles", draw_channel_tiles, EVERY_FORMAT),
    MappingKind("conv psum chain 2", chain_drawer(2, 4), EVERY_FORMAT),
    MappingKind("conv psum chain 4", chain_drawer(4, 2), EVERY_FORMAT),
    MappingKind("conv psum chain 8", chain_drawer(8, 1), EVERY_FORMAT),
    MappingKind("conv psum chain 2 interleaved iacts", draw_chain_interleaved, EVERY_FORMAT),
    MappingKind("conv row split", draw_row_split, INT_AND_FP8),
    MappingKind("conv row split on two mesh rows", draw_row_split_two_rows, INT_AND_FP8),
    MappingKind("grouped conv", draw_grouped, EVERY_FORMAT),
    MappingKind("conv max pooling", pooling_drawer("max"), EVERY_FORMAT),
    MappingKind("conv average pooling", pooling_drawer("avg"), EVERY_FORMAT),
    MappingKind("row stationary", draw_row_stationary, INT_AND_FP8),
    MappingKind("depthwise", draw_depthwise, EVERY_FORMAT),
    MappingKind("depthwise max pooling", depthwise_pooling_drawer("max"), EVERY_FORMAT),
    MappingKind("depthwise average pooling", depthwise_pooling_drawer("avg"), EVERY_FORMAT),
    MappingKind("depthwise any shape", draw_depthwise_shapes, EVERY_FORMAT),
    MappingKind("fc", draw_fc, EVERY_FORMAT),
    MappingKind("fc K tiles", draw_fc_k_tiles, EVERY_FORMAT),
    MappingKind("fc batch tiles", draw_fc_batch_tiles, EVERY_FORMAT),
    MappingKind("fc any shape", draw_fc_any, EVERY_FORMAT),
    MappingKind("grouped conv small groups", draw_grouped_small, INT_AND_FP8),
    MappingKind("conv pooling across tiles", pool_across_drawer(), EVERY_FORMAT),
    MappingKind("conv row split with padding", draw_row_split_padded, INT_AND_FP8),
    MappingKind("row stationary dilation", draw_row_stationary_dilated, INT_AND_FP8),
    MappingKind("conv any shape", draw_any_shape, EVERY_FORMAT),
    MappingKind("conv any shape pooled", lambda rng, number_format: draw_any_shape(rng, number_format, True),
                EVERY_FORMAT),
    MappingKind("conv pooling stride 3", pool_stride3_drawer(), EVERY_FORMAT),
    MappingKind("conv pooling over a short last row tile", pool_short_tile_drawer(), EVERY_FORMAT),
    MappingKind("row stationary any shape", draw_row_stationary_any, EVERY_FORMAT),
]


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


def draw_kind_layer(rng, kind, number_format, attempts=DRAW_ATTEMPTS):
    """A layer of the mapping kind in format number_format that the mapper accepts, or None after that many refusals."""
    for _ in range(attempts):
        layer = kind.draw(rng, number_format)
        if layer is not None and accepted(layer, np.random.default_rng(int(rng.integers(1 << 31)))):
            return layer
    return None


def probe_pending(seed):
    """The pending kinds the mapper accepts, and those it refuses in every format."""
    taken, refused = [], []
    for index, kind in enumerate(MAPPING_KINDS):
        if not kind.pending:
            continue
        # a stream of its own, so the other layers of a seed stay the same
        rng = np.random.default_rng([seed, 2, index])
        if any(draw_kind_layer(rng, kind, number_format, PROBE_ATTEMPTS) for number_format in kind.formats):
            taken.append(kind)
        else:
            refused.append(kind)
    return taken, refused


class Deck:
    """Every drawn kind once in a shuffled order, then again, each in the format drawn least so far."""

    def __init__(self, rng, kinds):
        self.rng = rng
        self.kinds = kinds
        self.order = []
        self.used = {}

    def draw_layer(self):
        """The next kind's name and a layer of it."""
        if not self.order:
            self.order = [self.kinds[k] for k in self.rng.permutation(len(self.kinds))]
        kind = self.order.pop(0)
        least = min(self.used.get(number_format, 0) for number_format in kind.formats)
        fewest = [number_format for number_format in kind.formats if self.used.get(number_format, 0) == least]
        first = str(self.rng.choice(fewest))
        for number_format in [first] + [other for other in kind.formats if other != first]:
            layer = draw_kind_layer(self.rng, kind, number_format)
            if layer is not None:
                self.used[number_format] = self.used.get(number_format, 0) + 1
                return kind.name, layer
        raise RuntimeError(f"the mapper refused {DRAW_ATTEMPTS} draws of {kind.name} in every format")


def draw_layer(rng):
    """The name and a layer of any kind that is not pending, for the preemption cases."""
    kinds = [kind for kind in MAPPING_KINDS if not kind.pending]
    kind = kinds[int(rng.integers(len(kinds)))]
    layer = draw_kind_layer(rng, kind, str(rng.choice(kind.formats)))
    if layer is None:
        raise RuntimeError(f"the mapper refused {DRAW_ATTEMPTS} draws of {kind.name}")
    return kind.name, layer


# Kinds of the preempted layer, none with psums. A fully connected layer reaches five tiles only
# with batch tiles, and a depthwise layer with channel tiles, bands or column blocks. The pooled convolutions are taller than in the layer cases, so that they have
# enough row tiles, and windows across row tiles need two rows a tile.
PREEMPTED_KINDS = [
    MappingKind("conv weight stationary", draw_conv, EVERY_FORMAT),
    MappingKind("fc batch tiles", draw_fc_batch_tiles, EVERY_FORMAT),
    MappingKind("conv max pooling", pooling_drawer("max", PREEMPT_HEIGHTS), EVERY_FORMAT),
    MappingKind("conv average pooling", pooling_drawer("avg", PREEMPT_HEIGHTS), EVERY_FORMAT),
    MappingKind("conv pooling across tiles", pool_across_drawer(PREEMPT_HEIGHTS, rows=(2,)), EVERY_FORMAT),
    MappingKind("depthwise any shape", draw_depthwise_shapes, EVERY_FORMAT),
]


def draw_preempted(rng):
    """A layer of a preempted kind, drawn with equal chance, with enough tiles to be preempted a few times."""
    kind = PREEMPTED_KINDS[int(rng.integers(len(PREEMPTED_KINDS)))]
    for _ in range(DRAW_ATTEMPTS):
        layer = kind.draw(rng, str(rng.choice(kind.formats)))
        if layer is None:
            continue
        mapping = trial_mapping(layer, np.random.default_rng(int(rng.integers(1 << 31))))
        if mapping is not None and PREEMPT_MIN_TILES <= mapping.tiles <= PREEMPT_MAX_TILES:
            return kind.name, layer, mapping
    raise RuntimeError(f"no preemptible layer of {kind.name} in {DRAW_ATTEMPTS} draws")


# CASES

def draw_case(rng, deck, count):
    layers = {}
    kinds = {}
    rings = {}
    for k in range(count):
        name = f"layer{k}"
        kinds[name], layers[name] = deck.draw_layer()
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
    spec = {"seed": int(rng.integers(1, 1 << 31)), "layers": layers, "completes": list(layers), "script": script}
    return spec, kinds


# A doorbell of ring 0 lands a random number of cycles after a tile of the ring-3 layer ended, so
# inside the next tile. The ring-3 layer needs a tile after that one, or it completes instead of
# giving way, and a doorbell during its prologue is avoided because that layer may never give way.
def draw_preempt_case(rng):
    low_kind, low, mapping = draw_preempted(rng)
    urgent_kind, urgent = draw_layer(rng)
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
    spec = {"seed": int(rng.integers(1, 1 << 31)), "buffers": {"save3": 32},
            "layers": {"low": low, "urgent": urgent}, "completes": ["low", "urgent"], "script": script}
    return spec, {"low": low_kind, "urgent": urgent_kind}


def print_layers(name, spec, kinds):
    for layer_name, layer in spec["layers"].items():
        extra = f" pool {layer['pool']}" if "pool" in layer else ""
        print(f"{name}: {layer_name} [{kinds[layer_name]}] {layer['kind']} {layer.get('format', 'int8')} "
              f"{layer['shape']} mapping {layer['mapping']}{extra} quant {layer['quant']}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cases", type=int, help="layer cases, by default enough to draw every kind once")
    parser.add_argument("--layers-per-case", type=int, default=LAYERS_PER_CASE)
    parser.add_argument("--preempt-cases", type=int, default=2)
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    print(f"random layers, seed {args.seed}")

    taken, refused = probe_pending(args.seed)
    for kind in taken:
        print(f"pending kind {kind.name}: accepted by the mapper, drawn, and no longer to be marked pending")
    for kind in refused:
        print(f"pending kind {kind.name}: not drawn, the mapper refuses it")
    kinds = [kind for kind in MAPPING_KINDS if not kind.pending] + taken
    deck = Deck(rng, kinds)
    cases = args.cases if args.cases is not None else -(-len(kinds) // args.layers_per_case)

    failed = 0
    drawn = set()
    for index in range(cases):
        name = f"random_{args.seed}_{index}"
        try:
            spec, layer_kinds = draw_case(rng, deck, args.layers_per_case)
            _, reports = gen_cases.build_spec(name, spec, args.out,
                                              f"generated by dv/model/gen_random.py --seed {args.seed}, case {index}")
        except (RuntimeError, cn_mapper.MappingError) as error:
            print(f"{name}: {error}")
            failed += 1
            continue
        drawn.update(layer_kinds.values())
        print_layers(name, spec, layer_kinds)
        for report in reports:
            print(f"{name}: {report}")

    # Preemption cases draw from their own stream, so the layer cases of a seed stay the same.
    preempt_rng = np.random.default_rng([args.seed, 1])
    for index in range(args.preempt_cases):
        name = f"random_preempt_{args.seed}_{index}"
        try:
            spec, layer_kinds = draw_preempt_case(preempt_rng)
            _, reports = gen_cases.build_spec(name, spec, args.out,
                                              f"generated by dv/model/gen_random.py --seed {args.seed}, "
                                              f"preemption case {index}")
        except (RuntimeError, cn_mapper.MappingError) as error:
            print(f"{name}: {error}")
            failed += 1
            continue
        print_layers(name, spec, layer_kinds)
        for line in spec["script"]:
            if line.startswith("wait_until"):
                print(f"{name}: doorbell {line.split()[2]} cycles after a tile of the low layer ended")
        for report in reports:
            print(f"{name}: {report}")

    missing = [kind.name for kind in kinds if kind.name not in drawn]
    print(f"kinds drawn: {len(drawn)} of {len(kinds)}" + (f", not drawn at this case count: {', '.join(missing)}"
                                                          if missing else ""))
    total = cases + args.preempt_cases
    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
