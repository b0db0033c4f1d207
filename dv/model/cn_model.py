import numpy as np
import ml_dtypes


# INTEGER HELPERS

def wrap32(values):
    values = np.asarray(values, dtype=np.int64)
    return ((values + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)


def pad_nhwc(x, pads, value):
    top, bottom, left, right = pads
    return np.pad(x, ((0, 0), (top, bottom), (left, right), (0, 0)),
                  mode="constant", constant_values=value)


def conv_output_size(size, kernel, stride, dilation, pad_before, pad_after):
    span = (kernel - 1) * dilation + 1
    return (size + pad_before + pad_after - span) // stride + 1


# CONVOLUTION

def conv2d_acc(x, w, stride=(1, 1), dilation=(1, 1), pads=(0, 0, 0, 0), groups=1, pad_value=0):
    """Integer accumulators of a grouped 2-D convolution.

    x is NHWC int8, w is (M, C / groups, R, S) int8. The input is padded with
    pad_value (the input zero point) and no zero point is subtracted, as in the
    MAC array. The result is NPQM int32 with two's-complement wrap.
    """
    n, h, width, c = x.shape
    m, cg, r, s = w.shape
    if c != cg * groups or m % groups:
        raise ValueError("channel counts do not match the group count")
    xp = pad_nhwc(x.astype(np.int64), pads, pad_value)
    p = conv_output_size(h, r, stride[0], dilation[0], pads[0], pads[1])
    q = conv_output_size(width, s, stride[1], dilation[1], pads[2], pads[3])
    mg = m // groups
    acc = np.zeros((n, p, q, m), dtype=np.int64)
    for g in range(groups):
        wg = w[g * mg:(g + 1) * mg].astype(np.int64)
        for ri in range(r):
            for si in range(s):
                y0 = ri * dilation[0]
                x0 = si * dilation[1]
                window = xp[:, y0:y0 + stride[0] * (p - 1) + 1:stride[0],
                            x0:x0 + stride[1] * (q - 1) + 1:stride[1],
                            g * cg:(g + 1) * cg]
                acc[..., g * mg:(g + 1) * mg] += np.einsum("npqc,mc->npqm", window, wg[:, :, ri, si])
    return wrap32(acc)


def depthwise_acc(x, w, stride=(1, 1), dilation=(1, 1), pads=(0, 0, 0, 0), pad_value=0):
    return conv2d_acc(x, w, stride, dilation, pads, groups=x.shape[3], pad_value=pad_value)


# FULLY CONNECTED

def matmul_acc(x, w):
    """x is (B, K) int8 and w is (N, K) int8, giving (B, N) int32."""
    return wrap32(x.astype(np.int64) @ w.astype(np.int64).T)


# INT4 WEIGHTS

INT4_MIN = -8
INT4_MAX = 7


def check_int4(w):
    if (np.asarray(w) < INT4_MIN).any() or (np.asarray(w) > INT4_MAX).any():
        raise ValueError("an INT4 weight lies outside -8 to 7")


def pack_int4(values):
    """Signed 4-bit values along the last axis, two per byte with the low nibble first.

    An odd count leaves the high nibble of the last byte zero.
    """
    values = np.asarray(values, dtype=np.int64)
    check_int4(values)
    if values.shape[-1] % 2:
        values = np.concatenate([values, np.zeros(values.shape[:-1] + (1,), np.int64)], axis=-1)
    nibbles = (values & 15).astype(np.uint8)
    return nibbles[..., 0::2] | nibbles[..., 1::2] << 4


def unpack_int4(packed, count):
    packed = np.asarray(packed, dtype=np.uint8)
    nibbles = np.stack([packed & 15, packed >> 4], axis=-1).reshape(packed.shape[:-1] + (-1,))
    return (nibbles[..., :count].astype(np.int64) ^ 8) - 8


# FP8 AND FP32 VALUES

FP8_TYPES = {"e4m3": ml_dtypes.float8_e4m3fn, "e5m2": ml_dtypes.float8_e5m2}
FP8_MAX = {"e4m3": 448.0, "e5m2": 57344.0}
FP8_NAN = 0x7F                    # output NaN of both formats
FP32_NAN = 0x7FC00000


def fp8_to_float(bits, kind):
    return np.asarray(bits, dtype=np.uint8).view(FP8_TYPES[kind]).astype(np.float32)


def float_to_fp8(values, kind):
    """FP32 to FP8 bits: nearest even, saturation to the largest finite value, NaN to 0x7F."""
    values = np.asarray(values, dtype=np.float32)
    limit = np.float32(FP8_MAX[kind])
    bits = np.clip(values, -limit, limit).astype(FP8_TYPES[kind]).view(np.uint8)
    return np.where(np.isnan(values), FP8_NAN, bits).astype(np.uint8)


def fp32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def canonical_nan(values):
    values = np.asarray(values, dtype=np.float32)
    return np.where(np.isnan(values), np.array(FP32_NAN, np.uint32).view(np.float32), values)


def fp32_add(a, b):
    with np.errstate(invalid="ignore", over="ignore"):
        return canonical_nan(np.add(a, b, dtype=np.float32))


def fp32_mul(a, b):
    with np.errstate(invalid="ignore", over="ignore", under="ignore"):
        return canonical_nan(np.multiply(a, b, dtype=np.float32))


def fp8_product(x, w):
    """Exact FP32 products of FP8 iact and weight values. A zero weight of either sign gives -0 whatever the iact."""
    with np.errstate(invalid="ignore"):
        product = np.multiply(x, w, dtype=np.float32)
    return np.where(w == 0, np.float32(-0.0), product).astype(np.float32)


def flush_subnormal(values):
    values = np.asarray(values, dtype=np.float32)
    tiny = np.abs(values) < np.finfo(np.float32).tiny
    return np.where(tiny, np.copysign(np.float32(0), values), values).astype(np.float32)


# FP8 ACCUMULATION

def fp32_accumulate_add(a, b):
    """One add of the accumulation: subnormal operands and results are zeros of their own sign."""
    with np.errstate(under="ignore"):
        return flush_subnormal(fp32_add(flush_subnormal(a), flush_subnormal(b)))


def fp32_accumulate(terms):
    """Adds the terms one at a time in the order given. The first term is written, not added to zero."""
    total = None
    with np.errstate(invalid="ignore"):
        for term in terms:
            total = canonical_nan(term) if total is None else fp32_accumulate_add(total, term)
    return total


def fp32_tree(terms):
    """Balanced tree of adds over the PEs of a drain group. Slots past the enabled PEs hold -0."""
    terms = list(terms)
    while len(terms) & (len(terms) - 1):
        terms.append(np.float32(-0.0))
    while len(terms) > 1:
        terms = [fp32_accumulate_add(a, b) for a, b in zip(terms[0::2], terms[1::2])]
    return canonical_nan(terms[0])


def reduction_order(channels, r, s, channel_block):
    """Filter taps in the order of the convolution loop nest: r, channel block, s, channel in the block.

    The blocks start at the first of the channels, a range.
    """
    order = []
    for ri in range(r):
        for block in range(channels.start, channels.stop, channel_block):
            for si in range(s):
                for ci in range(block, min(block + channel_block, channels.stop)):
                    order.append((ci, ri, si))
    return order


def fp8_conv_acc(x, w, kind, stride=(1, 1), dilation=(1, 1), pads=(0, 0, 0, 0), groups=1, pad_value=0,
                 channel_block=16, plan=None):
    """FP32 sums of a grouped convolution of FP8 bit patterns, NHWC in and NPQM out.

    Padded taps multiply the pad value as any other byte, so a NaN weight
    meeting a padded zero still gives NaN. plan splits the sum as the mapping
    does (reduction_plan), by default one PE over every channel and row of a
    group. Its channel ranges count input channels of the layer, and a PE adds
    the channels of its range that belong to the group, with channel blocks
    counted from the start of the range, and a third range, when given, holds
    the kernel columns of its tap group. A dict plan holds one plan per group
    under "groups". A PE whose range holds none of the group's channels adds
    only zero weights, so its sum is -0.
    """
    n, h, width, c = x.shape
    m, cg, r, s = w.shape
    if c != cg * groups or m % groups:
        raise ValueError("channel counts do not match the group count")
    xp = fp8_to_float(pad_nhwc(np.asarray(x, np.uint8), pads, pad_value), kind)
    wf = fp8_to_float(w, kind)
    p = conv_output_size(h, r, stride[0], dilation[0], pads[0], pads[1])
    q = conv_output_size(width, s, stride[1], dilation[1], pads[2], pads[3])
    mg = m // groups
    out = np.zeros((n, p, q, m), dtype=np.float32)
    for g in range(groups):
        group_channels = range(g * cg, (g + 1) * cg)
        group_plan = plan["groups"][g] if isinstance(plan, dict) else plan
        if group_plan is None:
            group_plan = [[[(group_channels, range(r))]]]

        def pe_sum(channels, rows, columns=range(s)):
            def products():
                for ci, ri, si in reduction_order(channels, r, s, channel_block):
                    if ci not in group_channels or ri not in rows or si not in columns:
                        continue
                    y0, x0 = ri * dilation[0], si * dilation[1]
                    window = xp[:, y0:y0 + stride[0] * (p - 1) + 1:stride[0],
                                x0:x0 + stride[1] * (q - 1) + 1:stride[1], ci]
                    yield fp8_product(window[..., None], wf[g * mg:(g + 1) * mg, ci - g * cg, ri, si])
            total = fp32_accumulate(products())
            return np.full((n, p, q, mg), -0.0, np.float32) if total is None else total
        out[..., g * mg:(g + 1) * mg] = planned_sum(group_plan, pe_sum)
    return out


def fp8_matmul_acc(x, w, kind, plan=None):
    """x is (B, K) and w is (N, K) FP8 bit patterns. Each PE adds its k in ascending order.

    plan holds k ranges in place of the (channels, rows) pairs of a convolution.
    """
    xf = fp8_to_float(x, kind)
    wf = fp8_to_float(w, kind)
    if plan is None:
        plan = [[[range(xf.shape[1])]]]
    return planned_sum(plan, lambda ks: fp32_accumulate(fp8_product(xf[:, k, None], wf[None, :, k]) for k in ks))


def planned_sum(plan, pe_sum):
    """Sum of the PE partial sums of a reduction split in space and time.

    plan lists the tiles of the reduction in tile order, each tile the
    clusters of its psum chain from the first to the last, and each cluster
    the enabled PEs of its drain group from the first PE of the group on.
    The group adds its PEs in a balanced tree, each cluster adds its group
    word to the word arriving on the chain, and each tile after the first
    adds the tile sum to the GLB psums.
    """
    def cluster_sum(cluster):
        return fp32_tree(pe_sum(*pe) if isinstance(pe, tuple) else pe_sum(pe) for pe in cluster)

    return fp32_accumulate(fp32_accumulate(cluster_sum(cluster) for cluster in tile) for tile in plan)


# POST-PROCESSOR

def shift_round_half_even(p, shift):
    """p / 2**shift rounded half to even, with p int64 and shift 0 to 63 per element."""
    p = np.asarray(p, dtype=np.int64)
    shift = np.broadcast_to(np.asarray(shift, dtype=np.int64), p.shape)
    # |p| < 2**47 here, so a shift of 48 or more always gives 0
    small = np.minimum(shift, 48)
    q = p >> small
    rem = p - (q << small)
    half = np.where(small > 0, np.int64(1) << np.maximum(small - 1, 0), 0)
    up = (small > 0) & ((rem > half) | ((rem == half) & ((q & 1) == 1)))
    q = q + up.astype(np.int64)
    return np.where(shift >= 48, 0, q)


def requantize(acc, bias, multiplier, shift, zero_point, clamp_min, clamp_max):
    """Output bytes of the post-processor for accumulators with channels in the last axis."""
    s = wrap32(np.asarray(acc, dtype=np.int64) + np.asarray(bias, dtype=np.int64))
    p = s * np.asarray(multiplier, dtype=np.int64)
    q = shift_round_half_even(p, shift)
    y = np.clip(q + zero_point, clamp_min, clamp_max)
    return y.astype(np.int8)


def fp8_output(psum, bias, scale, clamp_low, clamp_high, kind):
    """FP8 bytes of the post-processor for FP32 psums with channels in the last axis.

    clamp_low and clamp_high are the FP8 bytes of the descriptor. A NaN never
    compares, so it passes both clamps and leaves as 0x7F.
    """
    t = fp32_add(psum, flush_subnormal(bias))
    u = fp32_mul(t, flush_subnormal(scale))
    low = fp8_to_float(clamp_low, kind)
    high = fp8_to_float(clamp_high, kind)
    u = np.where(u < low, low, u)
    u = np.where(u > high, high, u)
    return float_to_fp8(u, kind)


# POOLING

POOL_RECIPROCALS = [32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096, 3641]   # round(2**15 / n)


def pool_windows(height, width, window, stride, pads, out_size):
    """Per output, the (row, column) of every window element in window order, None where padded."""
    windows = {}
    for yo in range(out_size[0]):
        for xo in range(out_size[1]):
            elements = []
            for r in range(window):
                for c in range(window):
                    row, col = yo * stride - pads[0] + r, xo * stride - pads[1] + c
                    elements.append((row, col) if 0 <= row < height and 0 <= col < width else None)
            windows[yo, xo] = elements
    return windows


def max_pool(y, window, stride, pads, out_size, kind="int8"):
    """Max pooling of NHWC outputs. Padded elements are skipped, and a window of padding only gives 0x00.

    FP8 elements compare by value, the first of equal values is kept (so the
    sign of a zero is that of the first zero met), and any NaN gives 0x7F.
    """
    n, height, width, c = y.shape
    out = np.zeros((n, out_size[0], out_size[1], c), dtype=y.dtype)
    for (yo, xo), elements in pool_windows(height, width, window, stride, pads, out_size).items():
        units = [y[:, row, col, :] for row, col in (e for e in elements if e is not None)]
        if not units:
            continue
        if kind == "int8":
            out[:, yo, xo, :] = np.max(np.stack(units), axis=0)
            continue
        best = units[0].copy()
        nan = np.isnan(fp8_to_float(best, kind))
        for unit in units[1:]:
            larger = fp8_to_float(unit, kind) > fp8_to_float(best, kind)
            best = np.where(larger, unit, best)
            nan |= np.isnan(fp8_to_float(unit, kind))
        out[:, yo, xo, :] = np.where(nan, FP8_NAN, best)
    return out


def fp8_average(units, count, kind):
    """FP8 average of the window's units (FP8 bytes, window along the first axis): the exact sum times
    R[count] / 2^15, rounded once. NaN, then infinities, decide the result first."""
    values = fp8_to_float(units, kind).astype(np.float64)
    # Every FP8 value is a multiple of 2^-16 below 2^16, so the sum and the product with R are exact
    # in float64, and ml-dtypes rounds float64 to FP8 in one step.
    total = np.where(np.isfinite(values), values, 0).sum(axis=0) + 0.0
    mean = total * POOL_RECIPROCALS[count - 1] / 32768
    limit = FP8_MAX[kind]
    out = np.clip(mean, -limit, limit).astype(FP8_TYPES[kind]).view(np.uint8)
    positive = (values == np.inf).any(axis=0)
    negative = (values == -np.inf).any(axis=0)
    largest = float_to_fp8(np.float32(limit), kind)
    out = np.where(positive, largest, np.where(negative, largest | 0x80, out))
    out = np.where(positive & negative, FP8_NAN, out)
    return np.where(np.isnan(values).any(axis=0), FP8_NAN, out).astype(np.uint8)


def avg_pool(y, window, stride, pads, out_size, zero_point, count_padded, kind="int8"):
    """Average pooling of int8 outputs by the reciprocal table, rounded half to even, or of FP8 outputs.

    A window of padding only gives the zero point (0x00 in FP8), whether or not padding is counted.
    """
    n, height, width, c = y.shape
    out = np.zeros((n, out_size[0], out_size[1], c), dtype=y.dtype)
    for (yo, xo), elements in pool_windows(height, width, window, stride, pads, out_size).items():
        present = [e for e in elements if e is not None]
        if not present:
            out[:, yo, xo, :] = 0 if kind != "int8" else np.clip(zero_point, -128, 127)
            continue
        if kind != "int8":
            count = window * window if count_padded else len(present)
            out[:, yo, xo, :] = fp8_average(np.stack([y[:, row, col, :] for row, col in present]), count, kind)
            continue
        total = sum(y[:, row, col, :].astype(np.int64) - zero_point for row, col in present)
        count = window * window if count_padded else len(present)
        q = shift_round_half_even(total * POOL_RECIPROCALS[count - 1], 15)
        out[:, yo, xo, :] = np.clip(q + zero_point, -128, 127)
    return out


# LAYERS

def conv_layer(x, w, bias, multiplier, shift, zero_point, clamp_min, clamp_max,
               stride=(1, 1), dilation=(1, 1), pads=(0, 0, 0, 0), groups=1, pad_value=0):
    acc = conv2d_acc(x, w, stride, dilation, pads, groups, pad_value)
    return acc, requantize(acc, bias, multiplier, shift, zero_point, clamp_min, clamp_max)


def fc_layer(x, w, bias, multiplier, shift, zero_point, clamp_min, clamp_max):
    acc = matmul_acc(x, w)
    return acc, requantize(acc, bias, multiplier, shift, zero_point, clamp_min, clamp_max)


def pool_layer(y, pool, zero_point, kind="int8"):
    """Pools the layer output y as the post-processor does, pool being a case's pooling record."""
    window, stride = pool["window"], pool["stride"]
    pads = tuple(pool.get("pads", (0, 0)))
    out_size = tuple(pool["out"])
    if pool["kind"] == "avg":
        return avg_pool(y, window, stride, pads, out_size, zero_point, pool.get("count_padded", False), kind)
    return max_pool(y, window, stride, pads, out_size, kind)


# CASE TENSORS
# Layers of the INT4 and FP8 formats, or with pooling. Integer scales come
# from the generator's own chooser, passed in as choose_scale.

def special_bytes(kind, names):
    """FP8 bytes of the named kinds: zero, negative_zero, subnormal and infinity (both signs) and nan."""
    fraction_bits = 3 if kind == "e4m3" else 2
    table = {"zero": [0x00], "negative_zero": [0x80], "nan": [0x7F], "infinity": [0x7C, 0xFC] if kind == "e5m2" else [],
             "subnormal": [sign | m for sign in (0x00, 0x80) for m in range(1, 1 << fraction_bits)]}
    return [b for name in names for b in table[name]]


def random_fp8(rng, shape, kind, spread, specials=(), share=0.1):
    """FP8 bytes of normally distributed values, with a share replaced by the named special bytes."""
    bits = float_to_fp8((rng.standard_normal(shape) * spread).astype(np.float32), kind)
    extra = special_bytes(kind, specials)
    if extra:
        pick = rng.random(shape) < share
        bits = np.where(pick, rng.choice(np.array(extra, np.uint8), shape), bits).astype(np.uint8)
    return bits


def layer_groups(layer):
    """Convolution groups of a case layer. A depthwise layer has one group per channel."""
    shape = layer["shape"]
    if layer["kind"] == "depthwise":
        return shape["C"]
    if layer["kind"] != "conv":
        return 1
    groups = shape.get("groups", 1)
    if shape["C"] % groups or shape["M"] % groups:
        raise ValueError("channel counts do not divide into the groups")
    return groups


def format_accumulators(layer, x, w, pad_value, plan=None):
    kind, shape = layer.get("format", "int8"), layer["shape"]
    stride = (shape.get("stride", 1),) * 2
    dilation = (shape.get("dilation", 1),) * 2
    fp8 = kind in FP8_TYPES
    if layer["kind"] in ("conv", "depthwise"):
        groups = layer_groups(layer)
        if fp8:
            return fp8_conv_acc(x, w, kind, stride, dilation, tuple(shape["pads"]), groups, pad_value, plan=plan)
        return conv2d_acc(x, w, stride, dilation, tuple(shape["pads"]), groups, pad_value)
    return fp8_matmul_acc(x, w, kind, plan) if fp8 else matmul_acc(x, w)


FP8_LARGE = {"e4m3": 0x7E, "e5m2": 0x5C}    # 448 and 256


def cancel_partials(x, w, plan, kind, fc):
    """Makes the PE partial sums of a split FP8 sum large and of opposite signs, in place.

    The first channel (or k) of every PE's share gets a large input and a
    large weight. The signs run + + - - along the shares in plan order, or
    + - when the count is even but not a multiple of 4, and an odd count
    starts with two halves, so the large terms add up to zero. The partial
    sums then round at a coarse step and cancel when they are added, so the
    result depends on the order of the adds and an order other than the
    specified one shows in the FP8 outputs. Padded taps lose their large
    terms, so the layers that use this have no padding.
    """
    large = FP8_LARGE[kind]
    half = large - (8 if kind == "e4m3" else 4)   # one exponent step down
    shares = [pe for tile in plan for cluster in tile for pe in cluster]
    count = len(shares)
    for index, share in enumerate(shares):
        negative = index % 2 if count % 4 == 2 else index // 2 % 2
        weight = (half if count % 2 and index < 2 else large) | (0x80 if negative else 0)
        if fc:
            x[:, share[0]] = large
            w[:, share[0]] = weight
        else:
            channels, rows = share
            x[..., channels[0]] = large
            w[:, channels[0], rows[0]:rows[-1] + 1] = weight


def make_format_tensors(layer, rng, choose_scale, x=None, plan=None):
    kind, shape = layer.get("format", "int8"), layer["shape"]
    quant = layer.get("quant", {})
    fp8 = kind in FP8_TYPES
    if layer["kind"] == "fc":
        x_shape, w_shape = (shape["B"], shape["K"]), (shape["N"], shape["K"])
    else:
        x_shape = (1, shape["H"], shape["W"], shape["C"])
        m = shape["C"] if layer["kind"] == "depthwise" else shape["M"]
        w_shape = (m, shape["C"] // layer_groups(layer), shape["R"], shape["S"])
    t = {"format": kind, "pad_value": quant.get("pad_value", 0)}

    if fp8:
        specials = quant.get("specials", [])
        share = quant.get("share", 0.1)
        drawn = x is None
        if drawn:
            x = random_fp8(rng, x_shape, kind, quant.get("spread", 2.0), specials, share)
        x = np.asarray(x, np.uint8).reshape(x_shape)
        w = random_fp8(rng, w_shape, kind, quant.get("spread", 2.0), quant.get("weight_specials", specials),
                       quant.get("weight_share", share))
        if quant.get("cancel") and plan and drawn:
            if isinstance(plan, dict):
                raise ValueError("cancel takes one plan for every group")
            cancel_partials(x, w, plan, kind, layer["kind"] == "fc")
        acc = format_accumulators(layer, x, w, t["pad_value"], plan)
        sigma = max(float(np.where(np.isfinite(acc), acc, 0).std()), 1e-3)
        channels = acc.shape[-1]
        scale = np.full(channels, quant.get("target", FP8_MAX[kind] / 8) / sigma, dtype=np.float32)
        bias = (rng.standard_normal(channels) * sigma * quant.get("bias_spread", 0.25)).astype(np.float32)
        low, high = quant.get("clamp", [0x00 if quant.get("relu") else 0x80 | (0x7E if kind == "e4m3" else 0x7B),
                                        0x7E if kind == "e4m3" else 0x7B])
        y = fp8_output(acc, bias, scale, low, high, kind)
        t.update(x=x, w=w, bias=bias, scale=scale, clamp=[low, high], zero_point=0, acc=acc)
    else:
        zero_point = quant.get("zero_point", 0)
        clamp = quant.get("clamp", [zero_point if quant.get("relu") else -128, 127])
        if x is None:
            x = rng.integers(-128, 128, x_shape, dtype=np.int8)
        x = np.asarray(x, np.int8).reshape(x_shape)
        low, high = (INT4_MIN, INT4_MAX + 1) if kind == "int4" else (-128, 128)
        w = rng.integers(low, high, w_shape, dtype=np.int8)
        acc = format_accumulators(layer, x, w, t["pad_value"])
        bias, multiplier, shift = choose_scale(acc, rng)
        y = requantize(acc, bias, multiplier, shift, zero_point, clamp[0], clamp[1])
        t.update(x=x, w=w, bias=bias, multiplier=multiplier, shift=shift, zero_point=zero_point, clamp=clamp,
                 acc=acc)

    if "pool" in layer:
        t["y_block"] = y
        y = pool_layer(y, layer["pool"], t["zero_point"], kind if fp8 else "int8")
    t["y"] = y
    return t
