import argparse
import sys
import time

import numpy as np

import cn_hw
import cn_mapper

FORMATS = ("int8", "int4", "e4m3", "e5m2")
MAC_UNITS = {"int8": 1024, "int4": 2048, "e4m3": 512, "e5m2": 512}


def primes_to(limit):
    sieve = np.ones(limit + 1, dtype=bool)
    sieve[:2] = False
    for p in range(2, int(limit ** 0.5) + 1):
        if sieve[p]:
            sieve[p * p::p] = False
    return np.flatnonzero(sieve)


PRIMES = primes_to(cn_mapper.FC_MAX_K)


# SHAPES

def draw_size(rng, most):
    """A size from 1 to most: an extreme, a prime, an odd size or a log-uniform one."""
    pick = rng.random()
    if pick < 0.1:
        return int(rng.choice([1, 2, most - 1, most]))
    if pick < 0.4:
        return int(rng.choice(PRIMES[PRIMES <= most]))
    size = int(np.exp(rng.uniform(0, np.log(most))))
    if pick < 0.6:
        size |= 1
    return min(max(size, 1), most)


def draw(rng):
    return {"B": int(rng.integers(1, cn_mapper.FC_MAX_BATCH + 1)),
            "K": draw_size(rng, cn_mapper.FC_MAX_K),
            "N": draw_size(rng, cn_mapper.FC_MAX_N),
            "format": str(rng.choice(FORMATS))}


def corners():
    """The bounds' corners in every format."""
    return [{"B": b, "K": k, "N": n, "format": f} for f in FORMATS
            for b in (1, cn_mapper.FC_MAX_BATCH) for k in (1, cn_mapper.FC_MAX_K) for n in (1, cn_mapper.FC_MAX_N)]


def outside():
    """Shapes one step past each bound, which the mapper must refuse."""
    k, n, b = cn_mapper.FC_MAX_K, cn_mapper.FC_MAX_N, cn_mapper.FC_MAX_BATCH
    return [{"B": 1, "K": k + 1, "N": 16, "format": "int8"}, {"B": 1, "K": 0, "N": 16, "format": "int8"},
            {"B": 1, "K": 64, "N": n + 1, "format": "int4"}, {"B": 1, "K": 64, "N": 0, "format": "e4m3"},
            {"B": b + 1, "K": 64, "N": 16, "format": "e5m2"}, {"B": 0, "K": 64, "N": 16, "format": "int8"}]


# MAPPING

def scratch_tensors(shape):
    """Zero tensors of the right types, which is all the mapper reads."""
    fp8 = shape["format"] in cn_mapper.FP8_FORMATS
    n, k = shape["N"], shape["K"]
    t = {"format": shape["format"], "pad_value": 0, "zero_point": 0,
         "x": np.zeros((shape["B"], k), np.uint8 if fp8 else np.int8),
         "w": np.zeros((n, k), np.uint8 if fp8 else np.int8)}
    if fp8:
        t.update(bias=np.zeros(n, np.float32), scale=np.ones(n, np.float32), clamp=[0x80, 0x7E])
    else:
        t.update(bias=np.zeros(n, np.int64), multiplier=np.ones(n, np.int64), shift=np.zeros(n, np.int64),
                 clamp=[-128, 127])
    return t


def sweep_one(shape):
    """Maps one shape and returns the plan and its estimated utilization and share of the read bound."""
    layer_shape = {key: shape[key] for key in ("B", "K", "N")}
    plan = cn_mapper.fc_plan(layer_shape, {}, shape["format"])
    cn_mapper.map_fc("sweep", layer_shape, {}, scratch_tensors(shape), cn_mapper.DramAllocator(0x100000),
                     traffic=False)
    macs = shape["B"] * shape["K"] * shape["N"]
    weight_bytes = shape["K"] * shape["N"] // (2 if shape["format"] == "int4" else 1)
    needed = weight_bytes + shape["B"] * (shape["K"] + shape["N"]) + 8 * shape["N"]
    return plan, macs / (MAC_UNITS[shape["format"]] * plan.cost), needed / cn_mapper.BEAT_BYTES / plan.cost


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=300)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    shapes = corners() + [draw(rng) for _ in range(args.count)]
    start = time.time()
    passed = failed = 0
    utilization = {f: [] for f in FORMATS}
    for shape in shapes:
        label = f"{shape['format']} B={shape['B']} K={shape['K']} N={shape['N']}"
        try:
            plan, used, bound = sweep_one(shape)
        except (cn_mapper.MappingError, cn_hw.ModelError) as error:
            print(f"FAIL {label}: refused: {error}")
            failed += 1
            continue
        passed += 1
        utilization[shape["format"]].append(used)
        print(f"PASS {label}: {plan.nodes} nodes x {plan.pes} PEs, {plan.n_tiles} N x {plan.k_split} K"
              f" x {plan.batch_split} batch tiles, about {plan.cost} cycles, MAC utilization {used:.1%},"
              f" {bound:.1%} of the read bound of the tensors")
    for shape in outside():
        label = f"{shape['format']} B={shape['B']} K={shape['K']} N={shape['N']}"
        try:
            sweep_one(shape)
        except cn_mapper.MappingError as error:
            print(f"PASS {label}: outside the bounds, refused: {error}")
            passed += 1
            continue
        print(f"FAIL {label}: outside the bounds, mapped")
        failed += 1
    for number_format, values in utilization.items():
        if values:
            print(f"{number_format}: {len(values)} shapes, estimated MAC utilization median {np.median(values):.1%},"
                  f" lowest {min(values):.1%}")
    print(f"seed {args.seed}, {len(shapes)} shapes in {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
