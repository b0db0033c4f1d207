import argparse
import sys
import time
from pathlib import Path

import numpy as np

import cn_hw
import cn_mapper

FORMATS = ("int8", "int4", "e4m3", "e5m2")
PRIMES = (2, 3, 5, 7, 11, 13, 17, 19, 23, 29, 31, 37, 41, 53, 97, 127, 251, 509, 1021, 2039)
KNOWN = Path(__file__).resolve().parent.parent / "tests" / "known_refusals_depthwise.txt"


# SHAPES

def draw_size(rng, low, high):
    """A size from low to high, mostly small, often odd or prime."""
    pick = rng.random()
    if pick < 0.25:
        choices = [p for p in PRIMES if low <= p <= high]
        if choices:
            return int(rng.choice(choices))
    if pick < 0.5:
        return min(int(rng.integers(low, min(high, 64) + 1)) | 1, high)
    if pick < 0.85:
        return int(rng.integers(low, min(high, 256) + 1))
    return int(rng.integers(low, high + 1))


def draw_channels(rng, high):
    pick = rng.random()
    if pick < 0.4:
        return 16 * int(rng.integers(1, high // 16 + 1))
    if pick < 0.6:
        choices = [c for c in (144, 192, 256, 384, 576, 1024) if c <= high]
        if choices:
            return int(rng.choice(choices))
    return int(rng.integers(1, high + 1))


def draw_pool(rng, p_out, q_out):
    """A pooling record of any window, stride, pad and kind whose windows fit the plane, or None."""
    window = int(rng.choice([2, 3]))
    pool_stride = int(rng.choice([1, 2, 2, 3]))
    pads = [int(rng.integers(0, window)), int(rng.integers(0, window))] if rng.random() < 0.6 else [0, 0]
    out = [(p_out + 2 * pads[0] - window) // pool_stride + 1, (q_out + 2 * pads[1] - window) // pool_stride + 1]
    if min(out) < 1 or (out[0] - 1) * pool_stride - pads[0] >= p_out or (out[1] - 1) * pool_stride - pads[1] >= q_out:
        return None
    pool = {"kind": str(rng.choice(["max", "avg"])), "window": window, "stride": pool_stride, "pads": pads,
            "out": out}
    if pool["kind"] == "avg" and rng.random() < 0.3:
        pool["count_padded"] = True
    return pool


def draw(rng, number_format=None, size_max=2048, channels_max=1024):
    """A depthwise layer within the bounds of the interface specification, in number_format or a drawn one.
    One in four is pooled and one in five has at most 16 channels."""
    number_format = number_format or str(rng.choice(FORMATS))
    r = int(rng.choice([3, 3, 5, 5, 1, 2, 4]))
    s = r if rng.random() < 0.8 else int(rng.integers(1, 6))
    stride = int(rng.choice([1, 2])) if r >= 2 else 1
    pads = [int(rng.integers(0, r)), int(rng.integers(0, r)), int(rng.integers(0, s)), int(rng.integers(0, s))]
    layer = {"kind": "depthwise", "format": number_format, "mapping": {}}
    h = max(draw_size(rng, 1, size_max), r - pads[0] - pads[1])
    w = max(draw_size(rng, 1, size_max), s - pads[2] - pads[3])
    channels = int(rng.integers(1, min(16, channels_max) + 1)) if rng.random() < 0.2 else draw_channels(rng, channels_max)
    if rng.random() < 0.25:
        p_out = (h + pads[0] + pads[1] - r) // stride + 1
        q_out = (w + pads[2] + pads[3] - s) // stride + 1
        pool = draw_pool(rng, p_out, q_out)
        if pool is None:
            return draw(rng, number_format, size_max, channels_max)
        layer["pool"] = pool
    layer["shape"] = {"H": h, "W": w, "C": channels, "R": r, "S": s, "stride": stride, "pads": pads}
    return layer


def scratch_tensors(layer):
    """Weights and parameters of the layer's size, and tensor addresses that leave its input and output unwritten."""
    shape = layer["shape"]
    c = shape["C"]
    fp8 = layer["format"] in ("e4m3", "e5m2")
    tensors = {"format": layer["format"], "pad_value": 0, "x_addr": 0x1000000000, "y_addr": 0x2000000000,
               "w": np.ones((c, 1, shape["R"], shape["S"]), dtype=np.uint8 if fp8 else np.int8),
               "bias": np.zeros(c), "zero_point": 0, "clamp": (0, 0x7E) if fp8 else (-128, 127)}
    if fp8:
        tensors["scale"] = np.ones(c)
    else:
        tensors.update(multiplier=np.ones(c, dtype=np.int64), shift=np.zeros(c, dtype=np.int64))
    return tensors


def describe(layer):
    shape = layer["shape"]
    text = (f"{layer['format']} C={shape['C']} {shape['H']}x{shape['W']} {shape['R']}x{shape['S']} "
            f"stride {shape['stride']} pads {tuple(shape['pads'])}")
    if "pool" in layer:
        pool = layer["pool"]
        text += (f" {pool['kind']} pool {pool['window']}x{pool['window']}/{pool['stride']} pads {tuple(pool['pads'])}"
                 f" out {tuple(pool['out'])}")
    return text


def read_known():
    lines = KNOWN.read_text().splitlines()
    return [line.strip() for line in lines if line.strip() and not line.startswith("#")]


def known_refusal(message, known):
    """True when every reason of a refusal is listed. The mapper joins the reasons of its strip widths with
    semicolons."""
    return all(any(text in reason for text in known) for reason in message.split("; "))


# SWEEP

def sweep(seed, count):
    rng = np.random.default_rng(seed)
    known = read_known()
    passed = failed = refused = 0
    utilization = []
    for index in range(count):
        layer = draw(rng)
        mapping = dict(layer["mapping"], pool=layer["pool"]) if "pool" in layer else layer["mapping"]
        try:
            mp = cn_mapper.map_depthwise(f"sweep{index}", layer["shape"], mapping, scratch_tensors(layer),
                                         cn_mapper.DramAllocator(0x100000), traffic=False)
        except (cn_mapper.MappingError, cn_hw.ModelError) as error:
            if isinstance(error, cn_mapper.MappingError) and known_refusal(str(error), known):
                print(f"KNOWN {index} {describe(layer)}: refused: {error}")
                refused += 1
            else:
                print(f"FAIL {index} {describe(layer)}: refused: {error}")
                failed += 1
            continue
        share = mp.macs / (mp.mac_units * mp.compute_cycles)
        utilization.append(share)
        print(f"PASS {index} {describe(layer)}: {mp.tiles} tiles, tile counts {mp.descriptor.tile_counts}, "
              f"{bin(mp.descriptor.node_mask).count('1')} nodes, estimated utilization {share:.1%}")
        passed += 1
    if utilization:
        print(f"estimated utilization: median {np.median(utilization):.1%}, lowest {min(utilization):.1%}")
    print(f"{refused} known refusals ({KNOWN.name})")
    return passed, failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300)
    args = parser.parse_args()
    start = time.time()
    passed, failed = sweep(args.seed, args.count)
    print(f"seed {args.seed}, {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
