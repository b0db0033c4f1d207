from fractions import Fraction

RECIPROCALS = (32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096, 3641)

# exponent bits, fraction bits, bias, largest finite value
FORMATS = {"e4m3": (4, 3, 7, Fraction(448)), "e5m2": (5, 2, 15, Fraction(57344))}

NAN = "nan"


# FP8 CODES

def decode(byte, kind):
    """Exact value of an FP8 byte, NAN, or a signed float infinity."""
    exponent_bits, fraction_bits, bias, _ = FORMATS[kind]
    sign = -1 if byte & 0x80 else 1
    exponent = byte >> fraction_bits & ((1 << exponent_bits) - 1)
    fraction = byte & ((1 << fraction_bits) - 1)
    top = (1 << exponent_bits) - 1
    if kind == "e4m3" and exponent == top and fraction == (1 << fraction_bits) - 1:
        return NAN
    if kind == "e5m2" and exponent == top:
        return sign * float("inf") if fraction == 0 else NAN
    if exponent == 0:
        return sign * Fraction(fraction, 1 << fraction_bits) * Fraction(2) ** (1 - bias)
    return sign * (1 + Fraction(fraction, 1 << fraction_bits)) * Fraction(2) ** (exponent - bias)


def encode(value, negative, kind):
    """fp8() of the output conversion: ties to even at the format's precision, then saturation.

    negative gives the sign of a zero result.
    """
    exponent_bits, fraction_bits, bias, largest = FORMATS[kind]
    magnitude = abs(value)
    lowest = 1 - bias
    exponent = lowest
    while magnitude >= Fraction(2) ** (exponent + 1):
        exponent += 1
    quantum = Fraction(2) ** (exponent - fraction_bits)
    magnitude = round(magnitude / quantum) * quantum
    sign = 0x80 if negative else 0
    if magnitude > largest:
        magnitude = largest
    if magnitude < Fraction(2) ** lowest:
        return sign | int(magnitude / Fraction(2) ** (lowest - fraction_bits))
    exponent = lowest
    while magnitude >= Fraction(2) ** (exponent + 1):
        exponent += 1
    fraction = int(magnitude / Fraction(2) ** exponent * (1 << fraction_bits)) - (1 << fraction_bits)
    return sign | (exponent + bias) << fraction_bits | fraction


# WINDOWS

def window_elements(yo, xo, window, stride, top, left, height, width):
    """Window elements in order, column innermost, None for a position outside the valid extent."""
    elements = []
    for r in range(window):
        for c in range(window):
            y, x = yo * stride - top + r, xo * stride - left + c
            elements.append((y, x) if 0 <= y < height and 0 <= x < width else None)
    return elements


def pool_int8(values, window, average, count_padded, zero_point):
    present = [v for v in values if v is not None]
    if not average:
        return max(present) if present else 0
    count = window * window if count_padded else len(present)
    if count == 0:
        return zero_point
    total = sum(v - zero_point for v in present)
    q = round(Fraction(total * RECIPROCALS[count - 1], 1 << 15))
    return min(max(q + zero_point, -128), 127)


def pool_fp8(codes, window, average, count_padded, kind):
    present = [b for b in codes if b is not None]
    values = [decode(b, kind) for b in present]
    if any(v is NAN for v in values):
        return 0x7F
    if not average:
        if not present:
            return 0x00
        best = 0
        for i in range(1, len(present)):
            if values[i] > values[best]:
                best = i
        return present[best]
    infinite = [v for v in values if isinstance(v, float)]
    if infinite:
        if any(v > 0 for v in infinite) and any(v < 0 for v in infinite):
            return 0x7F
        return encode(FORMATS[kind][3], infinite[0] < 0, kind)
    count = window * window if count_padded else len(present)
    if count == 0:
        return 0x00
    total = sum(values, Fraction(0))
    v = total * RECIPROCALS[count - 1] / (1 << 15)
    return encode(v, v < 0, kind)


def pool(block, valid, window, stride, pads, out_size, average, count_padded, zero_point, kind):
    """Pools block[y][x][lane] over its valid extent (height, width), one loop per output byte.

    block holds int8 values, or FP8 bytes for kind "e4m3" or "e5m2".
    """
    height, width = valid
    lanes = len(block[0][0])
    out = []
    for yo in range(out_size[0]):
        row = []
        for xo in range(out_size[1]):
            elements = window_elements(yo, xo, window, stride, pads[0], pads[1], height, width)
            unit = []
            for lane in range(lanes):
                values = [None if e is None else int(block[e[0]][e[1]][lane]) for e in elements]
                if kind == "int8":
                    unit.append(pool_int8(values, window, average, count_padded, zero_point))
                else:
                    unit.append(pool_fp8(values, window, average, count_padded, kind))
            row.append(unit)
        out.append(row)
    return out
