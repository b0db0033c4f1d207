import argparse
import copy
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

import cn_desc
import cn_hw
import cn_mapper
import cn_model


def load_expect(path):
    expected = []
    with open(path) as f:
        for line in f:
            fields = line.split("#")[0].split()
            if fields:
                expected.append((int(fields[0], 16), int(fields[1], 16).to_bytes(32, "little"), int(fields[2], 16)))
    return expected


def compare_dram(dram, expected):
    errors = []
    for address, data, mask in expected:
        actual = dram.read(address, 32)
        for i in range(32):
            if mask >> i & 1 and actual[i] != data[i]:
                errors.append(f"byte {address + i:010x}: model {actual[i]:02x}, expected {data[i]:02x}")
    return errors


class Host:
    """The testbench host commands, applied to the model."""

    def __init__(self, case_dir):
        self.case_dir = case_dir
        self.dram = cn_hw.Dram()
        self.dram.load_hex(case_dir / "dram.hex")
        self.expected = load_expect(case_dir / "expect.hex")
        self.npu = cn_hw.Instance(self.dram)
        self.heads = [0] * 4
        self.errors = []
        self.checks = 0

    def check(self, condition, message):
        self.checks += 1
        if not condition:
            self.errors.append(message)

    def command(self, words):
        op, args = words[0], words[1:]
        npu = self.npu
        if op == "reg_write":
            npu.reg_write(int(args[0], 16), int(args[1], 16))
        elif op == "reg_expect":
            npu.run()
            offset, value, mask = (int(a, 16) for a in args)
            actual = npu.reg_read(offset)
            self.check(actual is not None, f"register {offset:03x} is not modelled")
            if actual is not None:
                self.check(actual & mask == value & mask,
                           f"register {offset:03x}: model {actual:x}, expected {value:x}")
        elif op == "ring":
            r, base, size = int(args[0]), int(args[1], 16), int(args[2])
            npu.reg_write(0x100 + 0x20 * r, base & 0xFFFFFFFF)
            npu.reg_write(0x104 + 0x20 * r, base >> 32)
            npu.reg_write(0x108 + 0x20 * r, size)
            self.heads[r] = npu.rings[r]["head"]
        elif op == "entry":
            r, kind = int(args[0]), args[1]
            a, b, irq = int(args[2], 16), int(args[3], 16), int(args[4], 16)
            words = [0] * 8
            types = {"nop": 0, "layer": 1, "signal": 2, "wait": 3, "fence": 4}
            if kind == "raw":
                words[0], words[1] = a, b
            else:
                words[0] = types[kind] | irq << 8
                if kind == "layer":
                    words[1], words[2] = a & 0xFFFFFFFF, a >> 32
                else:
                    words[3] = a | b << 8
            ring = npu.rings[r]
            address = ring["base"] + 32 * self.heads[r]
            self.dram.write(address, b"".join(w.to_bytes(4, "little") for w in words))
            self.heads[r] = (self.heads[r] + 1) % (1 << ring["size"])
        elif op == "doorbell":
            r = int(args[0])
            npu.reg_write(0x10C + 0x20 * r, self.heads[r])
        elif op in ("wait_ring", "wait_idle", "wait_irq"):
            npu.run()
        elif op == "expect_ring_state":
            npu.run()
            r, state = int(args[0]), int(args[1])
            self.check(npu.rings[r]["state"] == state, f"ring {r} state {npu.rings[r]['state']}, expected {state}")
        elif op == "expect_fault":
            npu.run()
            code, r = int(args[0]), int(args[1])
            info = npu.fault_info
            self.check(info >> 31 and info & 0xFF == code and info >> 8 & 3 == r,
                       f"fault record {info:08x}, expected code {code} ring {r}")
            npu.reg_write(0x040, 0)
        elif op == "clear_ring":
            npu.reg_write(0x114 + 0x20 * int(args[0]), 1 << 31)
        elif op == "read_error":
            npu.read_errors.append((int(args[0], 16), int(args[1], 16)))
        elif op == "write_error":
            npu.write_errors.append((int(args[0], 16), int(args[1], 16)))
        elif op == "reset":
            npu.reset()
            self.heads = [0] * 4
        elif op == "check_dram":
            npu.run()
            mismatches = compare_dram(self.dram, self.expected)
            self.check(not mismatches, f"{len(mismatches)} DRAM bytes differ, first {mismatches[:3]}")
        elif op in ("wait", "wait_reg", "latency", "backpressure", "mark", "mark_reg", "report_util", "report_bound",
                    "backpressure_r", "mark_reg64", "mark_count", "expect_delta", "expect_delta_equal",
                    "expect_counter_cycles", "wait_until", "wait_read_count", "wait_read_after",
                    "wait_rdata_after", "wait_write_after", "expect_cycles", "report_worst", "writable"):
            pass
        else:
            self.check(False, f"unknown command {op}")

    def run(self):
        for line in (self.case_dir / "script.txt").read_text().splitlines():
            words = line.split("#")[0].split()
            if words:
                self.command(words)
        self.check(self.checks > 0, "the script checks nothing")
        return self.errors


# MODEL AND MAPPER CHECKS

def check_rounding():
    """Requantization against exact rational arithmetic, ties included."""
    rng = np.random.default_rng(5)
    acc = np.concatenate([rng.integers(-(1 << 31), 1 << 31, 2000), [-3, -2, -1, 1, 2, 3, 6, -6, 10, -10]])
    bias = rng.integers(-(1 << 20), 1 << 20, acc.size)
    multiplier = rng.integers(0, 1 << 16, acc.size)
    shift = rng.integers(0, 64, acc.size)
    multiplier[-10:], shift[-10:], bias[-10:] = 1, 1, 0
    got = cn_model.requantize(acc, bias, multiplier, shift, 3, -100, 100)
    for k in range(acc.size):
        s = (int(acc[k]) + int(bias[k]) + (1 << 31)) % (1 << 32) - (1 << 31)
        q = round(Fraction(s * int(multiplier[k]), 1 << int(shift[k])))
        if int(got[k]) != min(max(q + 3, -100), 100):
            return False
    return True


def small_conv():
    shape = {"H": 4, "W": 8, "C": 16, "M": 8, "R": 3, "S": 3, "pads": [1, 1, 1, 1]}
    tensors = {"x": np.zeros((1, 4, 8, 16), np.int8), "w": np.zeros((8, 16, 3, 3), np.int8),
               "bias": np.zeros(8, np.int64), "multiplier": np.ones(8, np.int64), "shift": np.zeros(8, np.int64),
               "pad_value": 0, "zero_point": 0, "clamp": [-128, 127]}
    return shape, tensors


def small_fc():
    shape = {"B": 1, "K": 128, "N": 64}
    tensors = {"x": np.zeros((1, 128), np.int8), "w": np.zeros((64, 128), np.int8),
               "bias": np.zeros(64, np.int64), "multiplier": np.ones(64, np.int64), "shift": np.zeros(64, np.int64),
               "pad_value": 0, "zero_point": 0, "clamp": [-128, 127]}
    return shape, tensors


def refused(function, *args):
    try:
        function(*args)
    except cn_mapper.MappingError:
        return True
    return False


def decode_faults():
    """Each decode check on a corrupted copy of a legal descriptor."""
    shape, tensors = small_conv()
    dram = cn_mapper.DramAllocator(1 << 20)
    legal = cn_mapper.map_conv("conv", shape, {"nodes": 2, "strip": 1}, tensors, dram).descriptor
    cases = []

    def variant(label, code, change):
        d = copy.deepcopy(legal)
        change(d)
        d = cn_desc.unpack(d.pack())
        cases.append((label, cn_hw.check_descriptor(d) == code))

    variant("legal descriptor decodes", 0, lambda d: None)
    variant("version 2", 2, lambda d: setattr(d, "version", 2))
    variant("FP8 mode", 2, lambda d: setattr(d, "mac_mode", 2))
    variant("pooling", 2, lambda d: setattr(d, "pooling", True))
    variant("group of 32", 2, lambda d: setattr(d, "group_log2", 5))
    variant("drain destination 1", 2, lambda d: setattr(d, "drain_dest", 1))
    variant("route outside the node mask", 2, lambda d: d.routes[0].__setitem__(2, 2))
    variant("psum source named twice", 2, lambda d: d.routes[4].__setitem__(0, 1) or d.routes[4].__setitem__(1, 1))
    variant("psum source is its own node", 2, lambda d: d.routes[4].__setitem__(1, 1))
    variant("clamp minimum above maximum", 2,
            lambda d: setattr(d.ppu, "clamp_min", 100) or setattr(d.ppu, "clamp_max", 99))
    variant("65 parameter channels", 2, lambda d: setattr(d.ppu, "param_channels", 65))
    variant("zero count", 2, lambda d: setattr(d.loads[1], "count2", 0))
    variant("zero element size", 2, lambda d: setattr(d.loads[0], "elem_bytes", 0))
    variant("static store", 2, lambda d: setattr(d.store, "static", True))
    variant("iact release of 33", 2, lambda d: setattr(d.levels[1], "iact_release", 33))

    def conflict(d):
        d.node_mask = 0xFF
        d.routes[2] = [None, None, 0, 1, None, None, None, None]
    variant("two sources on one link", 3, conflict)

    def tree(d):
        d.node_mask = 0xFF
        d.routes[2] = [0] * 8
    variant("broadcast tree", 0, tree)
    return cases


def mapper_refusals():
    shape, tensors = small_conv()
    cases = []
    take = cn_mapper.DramAllocator(1 << 20)
    cases.append(("strip beyond the iact register file", refused(cn_mapper.map_conv, "c", dict(shape, W=32),
                                                                  {"strip": 16}, tensors, take)))
    cases.append(("tile over TILE_LIMIT", refused(cn_mapper.map_conv, "c", shape,
                                                   {"strip": 1, "tile_limit": 100}, tensors, take)))
    cases.append(("GLB budget", refused(cn_mapper.map_conv, "c", dict(shape, C=256, R=5, S=5, pads=[2, 2, 2, 2]),
                                        {"strip": 1}, tensors, take)))
    fc_shape, fc_tensors = small_fc()
    legal = cn_mapper.map_fc("fc", fc_shape, {"pes": 8}, fc_tensors, take)
    d = copy.deepcopy(legal.descriptor)
    for src in d.sources[:2]:
        src.counts = [1, 1, src.counts[3], src.counts[2]]
        src.strides = [0, 0, src.strides[3], src.strides[2]]
        src.col_steps = [0, 0, 1, 0]
    cases.append(("PE-major weight fill breaks the multicast rule", refused(cn_mapper.check_multicast, d)))
    cases.append(("PE-major weight fill hangs the model", not cn_hw.Cluster(d).flow_check(d.routes, [0])))
    return cases


def round_trip():
    shape, tensors = small_conv()
    dram = cn_mapper.DramAllocator(1 << 36)
    d = cn_mapper.map_conv("conv", shape, {"nodes": 8, "strip": 1}, tensors, dram).descriptor
    words = d.pack()
    return [("descriptor pack and unpack round trip", cn_desc.unpack(words).pack() == words)]


def hazards():
    """The model runs tiles overlapped, so a region reused too early must give wrong outputs."""
    shape = {"H": 16, "W": 16, "C": 16, "M": 8, "R": 3, "S": 3, "stride": 2, "pads": [0, 1, 0, 1]}
    rng = np.random.default_rng(3)
    x = rng.integers(-128, 128, (1, 16, 16, 16), dtype=np.int8)
    w = rng.integers(-128, 128, (8, 16, 3, 3), dtype=np.int8)
    tensors = {"x": x, "w": w, "bias": np.zeros(8, np.int64), "multiplier": np.full(8, 1 << 10, np.int64),
               "shift": np.full(8, 20, np.int64), "pad_value": 0, "zero_point": 0, "clamp": [-128, 127]}
    expected = cn_model.conv_layer(x, w, tensors["bias"], tensors["multiplier"], tensors["shift"], 0, -128, 127,
                                   stride=(2, 2), pads=(0, 1, 0, 1))[1].ravel()
    mapping = cn_mapper.map_conv("conv", shape, {"strip": 2}, tensors, cn_mapper.DramAllocator(1 << 20))

    def outputs(change):
        d = copy.deepcopy(mapping.descriptor)
        change(d)
        dram = cn_hw.Dram()
        for address, data in mapping.images:
            dram.write(address, data)
        cn_hw.run_descriptor(d.pack(), dram)
        address, length = mapping.regions["output"]
        return np.frombuffer(dram.read(address, length), np.int8)

    def plain_input(d):
        d.loads[1].streaming = d.sources[2].streaming = d.sources[3].streaming = False

    def plain_output(d):
        d.ppu.out_streaming = d.store.streaming = False

    return [("mapped stride-2 conv matches the layer model", np.array_equal(outputs(lambda d: None), expected)),
            ("single-buffered input region is caught", not np.array_equal(outputs(plain_input), expected)),
            ("single-buffered output region is caught", not np.array_equal(outputs(plain_output), expected))]


def unit_checks():
    checks = [("requantization rounds half to even", check_rounding())]
    checks += decode_faults() + mapper_refusals() + round_trip() + hazards()
    return checks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True, type=Path)
    args = parser.parse_args()
    passed = failed = 0
    for label, ok in unit_checks():
        print(f"{'PASS' if ok else 'FAIL'} {label}")
        passed += ok
        failed += not ok
    for case_dir in sorted(p for p in args.cases.iterdir() if (p / "script.txt").exists()):
        try:
            errors = Host(case_dir).run()
        except (cn_hw.ModelError, ValueError) as error:
            errors = [f"model error: {error}"]
        if errors:
            failed += 1
            print(f"FAIL {case_dir.name}: " + "; ".join(errors))
        else:
            passed += 1
            print(f"PASS {case_dir.name}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
