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


# FP8 ACCUMULATION

FP8_TYPES = {"e4m3": ml_dtypes.float8_e4m3fn, "e5m2": ml_dtypes.float8_e5m2}


def fp8_dot(x, w, kind, order):
    """FP32 sum of exact FP8 products, added one term at a time in the given order.

    x and w hold FP8 bit patterns (uint8) with the reduction in the last axis.
    order lists the reduction indices in the order the datapath adds them.
    """
    dtype = FP8_TYPES[kind]
    xf = x.view(dtype).astype(np.float32)
    wf = w.view(dtype).astype(np.float32)
    total = np.zeros(np.broadcast_shapes(xf.shape[:-1], wf.shape[:-1]), dtype=np.float32)
    for k in order:
        total = (total + xf[..., k] * wf[..., k]).astype(np.float32)
    return total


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


# POOLING

def max_pool(x, window, stride):
    n, h, width, c = x.shape
    p = (h - window[0]) // stride[0] + 1
    q = (width - window[1]) // stride[1] + 1
    out = np.full((n, p, q, c), -128, dtype=np.int64)
    for ri in range(window[0]):
        for si in range(window[1]):
            out = np.maximum(out, x[:, ri:ri + stride[0] * (p - 1) + 1:stride[0],
                                    si:si + stride[1] * (q - 1) + 1:stride[1], :])
    return out.astype(np.int8)


def avg_pool(x, window, stride, reciprocal, shift):
    """Window sum times a per-layer reciprocal, shifted with round half to even."""
    n, h, width, c = x.shape
    p = (h - window[0]) // stride[0] + 1
    q = (width - window[1]) // stride[1] + 1
    total = np.zeros((n, p, q, c), dtype=np.int64)
    for ri in range(window[0]):
        for si in range(window[1]):
            total += x[:, ri:ri + stride[0] * (p - 1) + 1:stride[0],
                       si:si + stride[1] * (q - 1) + 1:stride[1], :]
    q_out = shift_round_half_even(total * reciprocal, shift)
    return np.clip(q_out, -128, 127).astype(np.int8)


# LAYERS

def conv_layer(x, w, bias, multiplier, shift, zero_point, clamp_min, clamp_max,
               stride=(1, 1), dilation=(1, 1), pads=(0, 0, 0, 0), groups=1, pad_value=0):
    acc = conv2d_acc(x, w, stride, dilation, pads, groups, pad_value)
    return acc, requantize(acc, bias, multiplier, shift, zero_point, clamp_min, clamp_max)


def fc_layer(x, w, bias, multiplier, shift, zero_point, clamp_min, clamp_max):
    acc = matmul_acc(x, w)
    return acc, requantize(acc, bias, multiplier, shift, zero_point, clamp_min, clamp_max)
