import argparse
import copy
import functools
import json
import math
import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

import cn_desc
import cn_hw
import cn_mapper
import cn_model
import pool_reference
import sweep_depthwise


KNOWN_ISSUES = Path(__file__).resolve().parent.parent / "tests" / "known_issues.txt"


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


def load_regions(path):
    """Lines 'ADDR LEN' in hex. A case without the file may read nowhere."""
    regions = []
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#")[0].split()
            if words:
                regions.append((int(words[0], 16), int(words[1], 16)))
    return regions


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
        self.readable = load_regions(case_dir / "readable.txt")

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
        elif op == "readable":
            self.readable.append((int(args[0], 16), int(args[1], 16)))
        elif op in ("wait", "wait_reg", "latency", "backpressure", "mark", "mark_reg", "report_util", "report_bound",
                    "backpressure_r", "mark_reg64", "mark_count", "expect_delta", "expect_delta_equal",
                    "expect_counter_cycles", "wait_until", "wait_read_count", "wait_read_after",
                    "wait_rdata_after", "wait_write_after", "expect_cycles", "report_cycles", "report_worst",
                    "writable", "expect_psum_credit_out", "layer_kind", "report_order", "expect_order_count"):
            pass
        else:
            self.check(False, f"unknown command {op}")

    def run(self):
        for line in (self.case_dir / "script.txt").read_text().splitlines():
            words = line.split("#")[0].split()
            if words:
                self.command(words)
        self.check(self.checks > 0, "the script checks nothing")
        # every block a tile load read lies in a readable region
        outside = sorted(b for b in self.npu.load_blocks if not cn_hw.overlaps(self.readable, b, 32))
        self.check(not outside, f"{len(outside)} blocks read outside the readable regions, first "
                                f"{[f'{b:010x}' for b in outside[:3]]}")
        return self.errors


def not_modelled_reason(script):
    """The reason a case gives for running outside this model, from a line '# not modelled: REASON'."""
    for line in script.read_text().splitlines():
        if line.startswith("# not modelled:"):
            return line.split(":", 1)[1].strip()
    return None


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


def small_conv(m=8):
    shape = {"H": 4, "W": 8, "C": 16, "M": m, "R": 3, "S": 3, "pads": [1, 1, 1, 1]}
    tensors = {"x": np.zeros((1, 4, 8, 16), np.int8), "w": np.zeros((m, 16, 3, 3), np.int8),
               "bias": np.zeros(m, np.int64), "multiplier": np.ones(m, np.int64), "shift": np.zeros(m, np.int64),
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
    shape, tensors = small_conv(16)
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
    variant("INT4 mode decodes", 0, lambda d: setattr(d, "mac_mode", 1))
    variant("E4M3 mode decodes", 0, lambda d: setattr(d, "mac_mode", 2))
    variant("E5M2 with a group of 2 decodes", 0, lambda d: setattr(d, "mac_mode", 3) or setattr(d, "group_log2", 1))
    variant("E4M3 with a psum route decodes", 0, lambda d: setattr(d, "mac_mode", 2) or d.routes[4].__setitem__(1, 0))
    variant("E4M3 with a tile reduction decodes", 0,
            lambda d: setattr(d, "mac_mode", 2) or setattr(d, "tile_reduce_mask", 1))
    variant("E5M2 adding the GLB psum region decodes", 0,
            lambda d: setattr(d, "mac_mode", 3) or setattr(d, "psum_in_glb", True))
    variant("pooling decodes", 0, lambda d: setattr(d, "pooling", True))
    variant("E4M3 average pooling decodes", 0,
            lambda d: setattr(d, "mac_mode", 2) or setattr(d, "pooling", True) or setattr(d.pool, "average", True))
    variant("E4M3 max pooling decodes", 0, lambda d: setattr(d, "mac_mode", 2) or setattr(d, "pooling", True))
    def pool_fields(**fields):
        def change(d):
            d.pooling = True
            d.pool.in_width, d.pool.in_height = 6, 4
            for key, value in fields.items():
                setattr(d.pool, key, value)
        return change
    variant("pooling at stride 3 with one column and one row left decodes", 0,
            pool_fields(stride=3, cut_columns=5, cut_rows=3))
    variant("pooling stride field 3", 2, pool_fields(stride=4))
    variant("every pooled column cut", 2, pool_fields(cut_columns=6))
    variant("every pooled row cut", 2, pool_fields(cut_rows=9))
    variant("cut fields without pooling decode", 0, lambda d: pool_fields(cut_columns=255)(d) or setattr(d, "pooling", False))
    variant("group of 32", 2, lambda d: setattr(d, "group_log2", 5))
    variant("drain destination 1", 2, lambda d: setattr(d, "drain_dest", 1))
    variant("route outside the node mask", 2, lambda d: d.routes[0].__setitem__(2, 2))
    variant("psum source named twice", 2, lambda d: d.routes[4].__setitem__(0, 1) or d.routes[4].__setitem__(1, 1))
    variant("psum source is its own node", 2, lambda d: d.routes[4].__setitem__(1, 1))
    variant("clamp minimum above maximum", 2,
            lambda d: setattr(d.ppu, "clamp_min", 100) or setattr(d.ppu, "clamp_max", 99))
    variant("E4M3 clamp -1 above -2", 2, lambda d: setattr(d, "mac_mode", 2) or setattr(d.ppu, "clamp_min", -72)
            or setattr(d.ppu, "clamp_max", -64))
    variant("E4M3 clamp -2 to -1 decodes", 0, lambda d: setattr(d, "mac_mode", 2) or setattr(d.ppu, "clamp_min", -64)
            or setattr(d.ppu, "clamp_max", -72))
    variant("65 parameter channels", 2, lambda d: setattr(d.ppu, "param_channels", 65))
    variant("zero count", 2, lambda d: setattr(d.loads[1], "count2", 0))
    variant("zero element size", 2, lambda d: setattr(d.loads[0], "elem_bytes", 0))
    variant("static store", 2, lambda d: setattr(d.store, "static", True))
    variant("element pad of 7 in 8 bytes decodes", 0, lambda d: setattr(d.loads[0], "elem_pad", 7))
    variant("element pad of 8 in 8 bytes", 2, lambda d: setattr(d.loads[0], "elem_pad", 8))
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
    int4 = dict(tensors, format="int4")
    cases.append(("INT4 refuses a strip of nine psum entries, INT8 maps it",
                  refused(cn_mapper.map_conv, "c", dict(shape, W=18), {"strip": 9, "rows": 1}, int4, take)
                  and not refused(cn_mapper.map_conv, "c", dict(shape, W=18), {"strip": 9, "rows": 1}, tensors,
                                  take)))
    cases.append(("24 output channels on three nodes map in INT8 and as shares of eight with INT4 weights",
                  not refused(cn_mapper.map_conv, "c", dict(shape, M=24), {"strip": 1, "nodes": 3}, int4, take)
                  and not refused(cn_mapper.map_conv, "c", dict(shape, M=24), {"strip": 1, "nodes": 3}, tensors,
                                  take)))
    cases.append(("eight output channels are refused on eight nodes without a row split and map on one",
                  refused(cn_mapper.map_conv, "c", shape, {"strip": 1, "nodes": 8}, tensors, take)
                  and not refused(cn_mapper.map_conv, "c", shape, {"strip": 1, "nodes": 1}, tensors, take)))
    pooled = {"strip": 1, "pool": {"kind": "max", "window": 3, "stride": 2, "pads": [1, 1], "out": [2, 4]}}
    cases.append(("convolution pooling across row tiles, one pooled row per tile, maps",
                  not refused(cn_mapper.map_conv, "c", shape, pooled, tensors, take)))
    stride1 = {"strip": 1, "pool": {"kind": "avg", "window": 3, "stride": 1, "pads": [1, 1], "out": [4, 4]}}
    cases.append(("convolution pooling with fewer pooled rows in the first row tile maps a partial block",
                  not refused(cn_mapper.map_conv, "c", shape, stride1, tensors, take)
                  and not refused(cn_mapper.map_conv, "c", dict(shape, M=4), stride1, tensors, take)))
    reach = {"strip": 1, "rows": 1, "pool": {"kind": "avg", "window": 3, "stride": 1, "pads": [1, 1], "out": [4, 4]}}
    cases.append(("convolution pooling that reaches back two row tiles",
                  refused(cn_mapper.map_conv, "c", shape, reach, tensors, take)))
    cases.append(("convolution pooling across row tiles with output-channel tiles maps",
                  not refused(cn_mapper.map_conv, "c", dict(shape, M=16), pooled, tensors, take)))
    short = {"strip": 1, "pool": dict(pooled["pool"], out=[3, 4])}
    mapped = cn_mapper.map_conv("c", dict(shape, H=5), short, tensors, take).descriptor
    cases.append(("convolution pooling of a short last row tile maps with its second row cut from the block",
                  mapped.pool.cut_rows == 1 and mapped.pool.in_height == 2 and mapped.tile_counts[1] == 3))
    trimmed = {"strip": 1, "pool": dict(pooled["pool"], out=[2, 4])}
    mapped = cn_mapper.map_conv("c", dict(shape, H=5), trimmed, tensors, take).descriptor
    cases.append(("convolution pooling leaves out the row tile that no window reads",
                  mapped.pool.cut_rows == 0 and mapped.tile_counts[1] == 2))
    # a band of 12 rows over 25 output rows, whose last band of one row the store's short count holds
    tall = dict(shape, H=25, R=1, S=1, pads=[0, 0, 0, 0])
    store = cn_mapper.map_conv_rows("c", tall, {"dataflow": "row stationary", "short": "bands"},
                                    dict(tensors, w=np.zeros((8, 16, 1, 1), np.int8)), take).descriptor.store
    cases.append(("row-stationary bands above 8 rows leave a short band of at most 7 rows",
                  store.count2 > 8 and 1 <= store.short_rows <= 7))

    # row-stationary pooling: the columns of the windows in one strip, the bands on level 1
    wide = dict(shape, H=19, W=19, M=16)
    rs_pool = {"dataflow": "row stationary", "nodes": 2,
               "pool": {"kind": "max", "window": 3, "stride": 2, "pads": [1, 1], "out": [10, 10]}}
    rs_tensors = dict(tensors, w=np.zeros((16, 16, 3, 3), np.int8), bias=np.zeros(16, np.int64),
                      multiplier=np.ones(16, np.int64), shift=np.zeros(16, np.int64))
    narrow = cn_mapper.map_conv_rows("c", dict(wide, W=13), dict(rs_pool, pool=dict(rs_pool["pool"], out=[10, 7])),
                                     rs_tensors, take).descriptor
    cases.append(("row-stationary pooling refused over 19 columns in two strips, 13 columns mapped in one",
                  refused(cn_mapper.map_conv_rows, "c", wide, rs_pool, rs_tensors, take)
                  and narrow.pool.cross and narrow.pool.cut_rows == 1 and narrow.tile_counts[:2] == [1, 5]))
    cases.append(("row-stationary pooling across bands refused with kernel-row passes",
                  refused(cn_mapper.map_conv_rows, "c", dict(wide, W=13), dict(rs_pool, group=2,
                          pool=dict(rs_pool["pool"], out=[10, 7])), rs_tensors, take)))
    fc_shape, fc_tensors = small_fc()
    cases.append(("INT4 fully connected with eight PEs", refused(cn_mapper.map_fc, "fc", fc_shape, {"pes": 8},
                                                                 dict(fc_tensors, format="int4"), take)))
    legal = cn_mapper.map_fc("fc", fc_shape, {"pes": 8}, fc_tensors, take)
    d = copy.deepcopy(legal.descriptor)
    for src in d.sources[:2]:
        src.counts = [1, 1, src.counts[3], src.counts[2]]
        src.strides = [0, 0, src.strides[3], src.strides[2]]
        src.col_steps = [0, 0, 1, 0]
    cases.append(("PE-major weight fill breaks the multicast rule", refused(cn_mapper.check_multicast, d)))
    cases.append(("PE-major weight fill hangs the model", not cn_hw.Cluster(d).flow_check(d.routes, [0])))

    # depthwise pooling over a short last strip
    layer = {"kind": "depthwise", "format": "int8",
             "shape": {"H": 19, "W": 19, "C": 40, "R": 3, "S": 3, "stride": 1, "pads": [1, 1, 1, 1]}}
    pool = {"kind": "max", "window": 3, "stride": 2, "pads": [1, 1], "out": [10, 10]}
    scratch = sweep_depthwise.scratch_tensors(layer)
    pooled = cn_mapper.map_depthwise("dw", layer["shape"], {"pool": pool}, scratch, take).descriptor
    cases.append(("depthwise pooling over 19 columns runs overlapping strips whose block ends at the edge",
                  pooled.pool.in_width == 19 and pooled.ppu.out_strides[2] < 2 * pooled.ppu.counts[1]))

    # node bands of a small depthwise layer, stored pixel by pixel within each band
    small = {"kind": "depthwise", "format": "int8",
             "shape": {"H": 56, "W": 56, "C": 8, "R": 3, "S": 3, "stride": 1, "pads": [1, 1, 1, 1]}}
    banded = cn_mapper.map_depthwise("dw", small["shape"], {}, sweep_depthwise.scratch_tensors(small), take).descriptor
    st = banded.store
    cases.append(("depthwise C = 8 on eight node bands of 7 rows stores each band pixel by pixel",
                  banded.node_mask == 0xFF and not st.slice and st.elem_bytes == 8
                  and (st.count1, st.count2, st.stride2) == (1, 7 * 56, 8)
                  and (st.count3, st.stride3) == (8, 7 * 56 * 8)))
    return cases


def round_trip():
    shape, tensors = small_conv()
    dram = cn_mapper.DramAllocator(1 << 36)
    eight_blocks, eight_tensors = small_conv(64)
    d = cn_mapper.map_conv("conv", eight_blocks, {"nodes": 8, "strip": 1}, eight_tensors, dram).descriptor
    words = d.pack()
    checks = [("descriptor pack and unpack round trip", cn_desc.unpack(words).pack() == words)]
    split = cn_mapper.map_conv("conv", shape, {"nodes": 2, "strip": 1, "row_split": 2}, tensors, dram).descriptor
    checks.append(("row split bands step in row pairs on both iact streams",
                   [split.loads[1].coord2_stride3, split.loads[2].coord2_stride3] == [1, 1]))
    split.loads[1].coord2_stride3, split.loads[2].coord2_stride3 = 127, -128
    back = cn_desc.unpack(split.pack())
    steps = [back.loads[1].coord2_stride3, back.loads[2].coord2_stride3]
    checks.append(("coordinate 2 step of level 3 round trip", steps == [127, -128]))
    return checks


def hazards():
    """The model runs tiles as overlapped as the tile rules allow, so a region reused too early must give wrong
    outputs."""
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

    # A plain per-tile load waits for the compute tile before it, and a compute tile waits for the store of a
    # plain output, so only sources that read one copy of a double-buffered input are a hazard.
    def plain_input(d):
        d.sources[2].streaming = d.sources[3].streaming = False

    def plain_output(d):
        d.ppu.out_streaming = d.store.streaming = False

    return [("mapped stride-2 conv matches the layer model", np.array_equal(outputs(lambda d: None), expected)),
            ("input sources on one half of a double-buffered region are caught",
             not np.array_equal(outputs(plain_input), expected)),
            ("single-buffered output region waits for its store", np.array_equal(outputs(plain_output), expected))]


# NUMBER FORMATS
# The exact references below work on Fractions and share no code with cn_model.

FORMATS = {"e4m3": (4, 3, 7), "e5m2": (5, 2, 15), "fp32": (8, 23, 127)}


@functools.lru_cache(maxsize=None)
def exact_decode(bits, kind):
    exponent_bits, mantissa_bits, bias = FORMATS[kind]
    sign = -1 if bits >> (exponent_bits + mantissa_bits) & 1 else 1
    exponent = bits >> mantissa_bits & ((1 << exponent_bits) - 1)
    mantissa = bits & ((1 << mantissa_bits) - 1)
    top = (1 << exponent_bits) - 1
    if kind == "e4m3" and exponent == top and mantissa == (1 << mantissa_bits) - 1:
        return math.nan
    if kind != "e4m3" and exponent == top:
        return math.nan if mantissa else sign * math.inf
    if exponent == 0:
        return sign * Fraction(mantissa, 1 << mantissa_bits) * Fraction(2) ** (1 - bias)
    return sign * (1 + Fraction(mantissa, 1 << mantissa_bits)) * Fraction(2) ** (exponent - bias)


def exact_round(magnitude, kind):
    """Nearest value of the format's precision to a non-negative Fraction, ties to even, no upper limit."""
    _, mantissa_bits, bias = FORMATS[kind]
    if magnitude == 0:
        return Fraction(0)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    quantum = Fraction(2) ** (max(exponent, 1 - bias) - mantissa_bits)
    return round(magnitude / quantum) * quantum


def exact_encode(value, kind):
    """Bit pattern of value, a Fraction or a float, on the rules of the FP8 output conversion."""
    exponent_bits, mantissa_bits, bias = FORMATS[kind]
    if isinstance(value, float) and math.isnan(value):
        return 0x7F
    negative = value < 0 or (isinstance(value, float) and math.copysign(1.0, value) < 0)
    codes = finite_codes(kind)
    largest = max(codes)
    if isinstance(value, float) and math.isinf(value):
        magnitude = largest
    else:
        magnitude = min(exact_round(abs(Fraction(value)), kind), largest)
    return codes[magnitude] | negative << 7


@functools.lru_cache(maxsize=None)
def finite_codes(kind):
    """Finite non-negative values of an FP8 format and their bit patterns."""
    return {exact_decode(b, kind): b for b in range(0x80) if isinstance(exact_decode(b, kind), Fraction)}


def fp32_exact_add(a, b):
    """IEEE binary32 sum of two finite floats with ties to even, returned as a float."""
    total = Fraction(float(a)) + Fraction(float(b))
    if total == 0:
        negative = math.copysign(1.0, float(a)) < 0 and math.copysign(1.0, float(b)) < 0
        return -0.0 if negative else 0.0
    rounded = exact_round(abs(total), "fp32")
    if rounded >= 2 ** 128:
        return math.copysign(math.inf, total)
    return math.copysign(float(rounded), total)


def check_int4():
    values = np.arange(-8, 8)
    packed = cn_model.pack_int4(values)
    odd = cn_model.pack_int4(np.array([[1, -1, 7], [-8, 0, 3]]))
    return [("INT4 packing round trip over -8 to 7", np.array_equal(cn_model.unpack_int4(packed, 16), values)),
            ("INT4 low nibble first", cn_model.pack_int4(np.array([1, -1]))[0] == 0xF1),
            ("INT4 odd count leaves the last high nibble zero", odd.tolist() == [[0xF1, 0x07], [0x08, 0x03]]),
            ("INT4 weight of 8 refused", refused_value(cn_model.pack_int4, np.array([8])))]


def refused_value(function, *args):
    try:
        function(*args)
    except ValueError:
        return True
    return False


def check_fp8_decode():
    checks = []
    for kind in ("e4m3", "e5m2"):
        got = cn_model.fp8_to_float(np.arange(256, dtype=np.uint8), kind)
        ok = True
        for bits in range(256):
            want = exact_decode(bits, kind)
            value = float(got[bits])
            if isinstance(want, float) and math.isnan(want):
                ok &= math.isnan(value)
            elif want == 0:
                ok &= value == 0 and (math.copysign(1.0, value) < 0) == bool(bits >> 7)
            else:
                ok &= value == want
        checks.append((f"{kind} decode of all 256 patterns (NaN, infinity, subnormals, -0)", ok))
    return checks


def check_fp8_encode():
    checks = []
    rng = np.random.default_rng(11)
    for kind in ("e4m3", "e5m2"):
        finite = sorted(finite_codes(kind))
        values = [float(v) for v in finite]
        for low, high in zip(finite, finite[1:]):
            middle = (low + high) / 2
            values += [float(middle), float(np.nextafter(np.float32(middle), np.float32(0))),
                       float(np.nextafter(np.float32(middle), np.float32(np.inf)))]
        largest = float(finite[-1])
        values += [largest * 1.0625, largest * 1.0624, largest * 1.07, 1e30, 3.4e38, math.inf,
                   1e-45, 2.0 ** -126, 2.0 ** -20, math.nan]
        values += list(rng.standard_normal(2000).astype(np.float32) * float(rng.choice([1e-3, 1.0, 1e3])))
        values = np.array(values + [-v for v in values], dtype=np.float32)
        got = cn_model.float_to_fp8(values, kind)
        mismatches = [(float(v), int(g), exact_encode(float(v), kind)) for v, g in zip(values, got)
                      if int(g) != exact_encode(float(v), kind)]
        checks.append((f"{kind} output conversion: ties, saturation, -0, subnormals, NaN "
                       f"({len(values)} values{', first mismatch ' + str(mismatches[0]) if mismatches else ''})",
                       not mismatches))
    return checks


def check_fp8_products():
    checks = []
    for kind in ("e4m3", "e5m2"):
        values = cn_model.fp8_to_float(np.arange(256, dtype=np.uint8), kind)
        with np.errstate(invalid="ignore"):
            products = values[:, None] * values[None, :]
        ok = True
        for a in range(256):
            for b in range(256):
                x, w = exact_decode(a, kind), exact_decode(b, kind)
                got = float(products[a, b])
                if isinstance(x, float) or isinstance(w, float):
                    continue
                want = x * w
                ok &= got == want and (want != 0 or (math.copysign(1.0, got) < 0) == bool((a ^ b) >> 7))
        checks.append((f"{kind} products exact in FP32 for all operand pairs", ok))
    return checks


def check_fp32_add():
    rng = np.random.default_rng(12)
    a = (rng.standard_normal(3000) * 2.0 ** rng.integers(-40, 40, 3000)).astype(np.float32)
    b = (rng.standard_normal(3000) * 2.0 ** rng.integers(-40, 40, 3000)).astype(np.float32)
    b[:500] = -a[:500] * np.float32(1 + 2 ** -20)
    b[500:600] = -a[500:600]
    a[600:700] = np.float32(3e38)
    b[600:700] = np.float32(1e38)
    specials = [(0.0, -0.0), (-0.0, -0.0), (2.0 ** -32, -(2.0 ** -32)), (1.0, 2.0 ** -24), (1.0, 3 * 2.0 ** -25)]
    a = np.concatenate([a, np.array([x for x, _ in specials], np.float32)])
    b = np.concatenate([b, np.array([y for _, y in specials], np.float32)])
    got = cn_model.fp32_add(a, b)
    ok = all(fp32_exact_add(x, y) == float(g) and math.copysign(1, fp32_exact_add(x, y)) == math.copysign(1, g)
             for x, y, g in zip(a, b, got))
    nan = cn_model.fp32_bits(cn_model.fp32_add(np.float32(np.inf), np.float32(-np.inf)))
    return [("FP32 add rounds to nearest even with signed zeros and overflow", ok),
            ("FP32 add of opposite infinities gives 0x7FC00000", int(nan) == 0x7FC00000)] + check_fp32_drain_add()


def check_fp32_drain_add():
    """The accumulation add flushes subnormals, and a drain group adds in a balanced tree, in both models."""
    tiny = np.float32(2.0 ** -127)
    normal = np.float32(2.0 ** -126)
    cases = [(tiny, np.float32(0.0), 0x00000000), (-tiny, np.float32(0.0), 0x00000000),
             (-tiny, np.float32(-0.0), 0x80000000), (np.float32(1.5) * normal, -normal, 0x00000000),
             (-np.float32(1.5) * normal, normal, 0x80000000), (np.float32(np.inf), np.float32(1.0), 0x7F800000)]
    ok = True
    for a, b, want in cases:
        model = int(cn_model.fp32_bits(cn_model.fp32_accumulate_add(a, b)))
        hw = int(cn_hw.fp32_add_bits(int(cn_model.fp32_bits(a)), int(cn_model.fp32_bits(b)))[0])
        ok &= model == want and hw == want
    # one by one this sums to 0, as a tree to 1
    terms = [np.float32(2.0 ** 24), np.float32(1.0), np.float32(1.0), np.float32(-2.0 ** 24)]
    tree = float(cn_model.fp32_tree(terms))
    three = int(cn_model.fp32_bits(cn_model.fp32_tree(terms[:3])))
    return [("accumulation add flushes subnormal operands and results to signed zeros", ok),
            ("a group of four adds in a balanced tree", tree == 1.0),
            ("a missing PE of a group adds -0", three == int(cn_model.fp32_bits(np.float32(2.0 ** 24))))]


def exact_fp8_sum(x_bits, w_bits, kind):
    """Sum of FP8 products one term at a time, each add rounded exactly, for finite operands."""
    total = None
    for a, b in zip(x_bits, w_bits):
        product = exact_decode(int(a), kind) * exact_decode(int(b), kind)
        sign = (int(a) ^ int(b)) >> 7
        term = float(product) if product else (-0.0 if sign else 0.0)
        if int(b) & 0x7F == 0:
            term = -0.0
        total = term if total is None else fp32_exact_add(total, term)
    return total


def check_fp8_accumulation():
    rng = np.random.default_rng(13)
    checks = []
    for kind in ("e4m3", "e5m2"):
        finite = np.array([b for b in range(256) if not math.isnan(float(exact_decode(b, kind)))
                           and not math.isinf(float(exact_decode(b, kind)))], np.uint8)
        x = rng.choice(finite, (1, 4, 5, 3))
        w = rng.choice(finite, (2, 3, 3, 2))
        x[0, 0, :, 0] = 0x80
        got = cn_model.fp8_conv_acc(x, w, kind, pads=(1, 0, 0, 1), pad_value=0x80, channel_block=2)
        xp = np.pad(x, ((0, 0), (1, 0), (0, 1), (0, 0)), constant_values=0x80)
        ok = True
        for p in range(got.shape[1]):
            for q in range(got.shape[2]):
                for m in range(2):
                    order = [(c, r, s) for r in range(3) for block in (0, 2) for s in range(2)
                             for c in range(block, min(block + 2, 3))]
                    want = exact_fp8_sum([xp[0, p + r, q + s, c] for c, r, s in order],
                                         [w[m, c, r, s] for c, r, s in order], kind)
                    value = float(got[0, p, q, m])
                    ok &= value == want and math.copysign(1, value) == math.copysign(1, want)
        checks.append((f"{kind} convolution sums in loop-nest order with -0 padding", ok))
        xf = rng.choice(finite, (2, 24))
        wf = rng.choice(finite, (3, 24))
        got = cn_model.fp8_matmul_acc(xf, wf, kind)
        ok = all(float(got[b, n]) == exact_fp8_sum(xf[b], wf[n], kind) for b in range(2) for n in range(3))
        checks.append((f"{kind} fully connected sums with k ascending", ok))
    nan_w = np.zeros((1, 1, 1, 1), np.uint8)
    nan_w[:] = 0x7F
    nan = cn_model.fp8_conv_acc(np.zeros((1, 1, 1, 1), np.uint8), nan_w, "e4m3")
    zero_inf = cn_model.fp8_matmul_acc(np.array([[0x00]], np.uint8), np.array([[0x7C]], np.uint8), "e5m2")
    checks.append(("NaN weight gives psum 0x7FC00000", int(cn_model.fp32_bits(nan)[0, 0, 0, 0]) == 0x7FC00000))
    checks.append(("E5M2 zero iact times infinite weight gives NaN",
                   int(cn_model.fp32_bits(zero_inf)[0, 0]) == 0x7FC00000))
    checks += check_fp8_zero_weights()
    negative_zero = cn_model.fp8_matmul_acc(np.array([[0x80, 0x80]], np.uint8), np.array([[0x38, 0x38]], np.uint8),
                                            "e4m3")
    checks.append(("first product written, so -0 + -0 stays -0",
                   int(cn_model.fp32_bits(negative_zero)[0, 0]) == 0x80000000))
    return checks


def check_fp8_zero_weights():
    """Zero weights of either sign give -0 against every iact byte, so they leave every sum unchanged."""
    checks = []
    for kind in ("e4m3", "e5m2"):
        values = cn_hw.fp8_values(kind)
        iacts = np.arange(256, dtype=np.uint8)
        products = [cn_model.fp8_product(cn_model.fp8_to_float(iacts, kind), np.float32(zero)) for zero in (0.0, -0.0)]
        checks.append((f"{kind} zero weights of both signs give -0 against all 256 iact bytes",
                       all((cn_model.fp32_bits(p) == 0x80000000).all() for p in products)))
        rng = np.random.default_rng(29)
        finite = np.array([b for b in range(256) if np.isfinite(values[b])], np.uint8)
        special = np.array([b for b in range(256) if not np.isfinite(values[b])], np.uint8)
        x = rng.choice(finite, (4, 40))
        w = rng.choice(finite[finite & 0x7F != 0], (3, 40))
        mixed_x, mixed_w = x.copy(), w.copy()
        zeros = rng.random((3, 40)) < 0.3
        mixed_w[zeros] = rng.choice(np.array([0x00, 0x80], np.uint8), zeros.sum())
        mixed_x[:, ::3] = rng.choice(special, mixed_x[:, ::3].shape)
        mixed_w[:, ::3] = 0x80
        mixed_w[:, 0] = 0x00
        want = np.zeros((4, 3), np.uint32)
        for b in range(4):
            for n in range(3):
                live = [k for k in range(40) if mixed_w[n, k] & 0x7F]
                want[b, n] = int(cn_model.fp32_bits(np.float32(exact_fp8_sum(mixed_x[b, live], mixed_w[n, live], kind))))
        got = cn_model.fp32_bits(cn_model.fp8_matmul_acc(mixed_x, mixed_w, kind))
        hw = np.zeros((4, 3), np.uint32)
        for b in range(4):
            for n in range(3):
                total = None
                for k in range(40):
                    term = np.float32(-0.0) if mixed_w[n, k] & 0x7F == 0 else values[mixed_x[b, k]] * values[mixed_w[n, k]]
                    term = np.asarray(term, np.float32).view(np.uint32)
                    total = term if total is None else cn_hw.fp32_add_bits(total, term)[0]
                hw[b, n] = int(total)
        checks.append((f"{kind} zero weights against NaN and infinite iacts leave the sums of the other terms",
                       (got == want).all() and (hw == want).all()))
    return checks


def check_fp8_output():
    f = np.float32
    psum = np.array([-0.0, -3.0, 1e30, np.nan, 0.0, np.inf, 1.0, 1.0, 300.0, -1e30, 1.0], f)
    bias = np.array([-0.0, 0.0, 0.0, 0.0, -1e-40, 0.0, 0.0, -1.0, 0.0, 0.0, 0.0], f)
    scale = np.array([1.0, 1.0, 1.0, 1.0, 1.0, 0.0, 3 * 2.0 ** -17, 1.0, 1.5, 1.0, 3 * 2.0 ** -10], f)
    relu = cn_model.fp8_output(psum, bias, scale, 0x00, 0x7E, "e4m3")
    wide = cn_model.fp8_output(psum, bias, scale, 0xFE, 0x7E, "e4m3")
    e5 = cn_model.fp8_output(psum, bias, scale, 0xFB, 0x7B, "e5m2")
    return [("E4M3 output with ReLU: -0 kept, negatives to +0, saturation, NaN, infinity times 0, ties",
             relu.tolist() == [0x80, 0x00, 0x7E, 0x7F, 0x00, 0x7F, 0x00, 0x00, 0x7E, 0x00, 0x02]),
            ("E4M3 output without clamp, subnormal bias read as zero",
             wide.tolist() == [0x80, 0xC4, 0x7E, 0x7F, 0x00, 0x7F, 0x00, 0x00, 0x7E, 0xFE, 0x02]),
            ("E5M2 output saturates at 57344, subnormal tie to even, NaN as 0x7F",
             e5.tolist() == [0x80, 0xC2, 0x7B, 0x7F, 0x00, 0x7F, 0x02, 0x00, 0x5F, 0xFB, 0x1A])]


def check_pooling():
    rng = np.random.default_rng(14)
    y = rng.integers(-128, 128, (1, 7, 6, 16), dtype=np.int8)
    checks = []
    for window, stride, pads in ((2, 2, (0, 0)), (3, 2, (1, 1)), (3, 1, (1, 0)), (2, 1, (1, 1))):
        out_size = ((7 + pads[0] - window) // stride + 1 + (pads[0] > 0), (6 + pads[1] - window) // stride + 1)
        got_max = cn_model.max_pool(y, window, stride, pads, out_size)
        got_avg = cn_model.avg_pool(y, window, stride, pads, out_size, 5, False)
        got_avg_padded = cn_model.avg_pool(y, window, stride, pads, out_size, 5, True)
        ok = True
        for yo in range(out_size[0]):
            for xo in range(out_size[1]):
                rows = [r for r in range(yo * stride - pads[0], yo * stride - pads[0] + window) if 0 <= r < 7]
                cols = [c for c in range(xo * stride - pads[1], xo * stride - pads[1] + window) if 0 <= c < 6]
                block = y[0][np.ix_(rows, cols)].astype(np.int64).reshape(-1, 16)
                ok &= np.array_equal(got_max[0, yo, xo], block.max(axis=0))
                for count, got in ((len(block), got_avg), (window * window, got_avg_padded)):
                    reciprocal = round(Fraction(1 << 15, count))
                    want = [min(max(round(Fraction(int(d) * reciprocal, 1 << 15)) + 5, -128), 127)
                            for d in (block - 5).sum(axis=0)]
                    ok &= got[0, yo, xo].tolist() == want
        checks.append((f"max and average pooling {window}x{window} stride {stride} pads {pads}", ok))
    fp = np.array([[0x00, 0x80, 0x38, 0xB8], [0x80, 0x00, 0x7F, 0x40]], np.uint8).reshape(1, 2, 2, 2)
    got = cn_model.max_pool(fp, 2, 2, (0, 0), (1, 1), "e4m3")
    checks.append(("E4M3 max pooling keeps the first of equal zeros and gives 0x7F for a NaN",
                   got.ravel().tolist() == [0x7F, 0x40]))
    zeros = np.array([0x80, 0x00, 0x00, 0x80], np.uint8).reshape(1, 2, 2, 1)
    checks.append(("E5M2 max pooling of -0 first keeps -0",
                   cn_model.max_pool(zeros, 2, 2, (0, 0), (1, 1), "e5m2").ravel().tolist() == [0x80]))
    padding_only = cn_model.max_pool(y, 2, 2, (2, 0), (2, 2))
    checks.append(("max window of padding only gives 0x00",
                   not padding_only[0, 0].any() and np.array_equal(padding_only[0, 1, 0], y[0, :2, :2].max(axis=(0, 1)))))
    for count_padded in (False, True):
        average = cn_model.avg_pool(y, 2, 2, (2, 0), (2, 2), -9, count_padded)
        checks.append((f"average window of padding only gives the zero point, padding counted {count_padded}",
                       (average[0, 0] == -9).all()))
    return checks


def check_fp8_average():
    """FP8 average pooling of both models against the exact mean times R[n] / 2^15, rounded once."""
    rng = np.random.default_rng(21)
    checks = []
    for kind in ("e4m3", "e5m2"):
        codes = [c | sign for c in finite_codes(kind).values() for sign in (0, 0x80)]
        table = cn_hw.fp8_values(kind)
        ok = True
        for _ in range(400):
            size = int(rng.integers(1, 10))
            count = int(rng.integers(size, 10))
            window = rng.choice(np.array(codes, np.uint8), size)
            mean = sum(exact_decode(int(b), kind) for b in window) * cn_model.POOL_RECIPROCALS[count - 1] / 32768
            want = exact_encode(mean, kind)
            model = int(cn_model.fp8_average(window[:, None], count, kind)[0])
            hw = cn_hw.pool_average_fp8([int(b) for b in window], table, count, kind)
            ok &= model == want and hw == want
        checks.append((f"{kind} average pooling rounds the exact mean once", ok))
    specials = [("e4m3", [0x80, 0x80], 2, 0x00), ("e4m3", [0x38, 0x7F], 2, 0x7F), ("e5m2", [0x7C, 0x3C], 2, 0x7B),
                ("e5m2", [0xFC, 0x3C, 0x7D], 3, 0x7F), ("e5m2", [0xFC, 0x7C], 2, 0x7F), ("e5m2", [0xFC], 4, 0xFB),
                ("e4m3", [0x81], 9, 0x80)]
    ok = True
    for kind, window, count, want in specials:
        model = int(cn_model.fp8_average(np.array(window, np.uint8)[:, None], count, kind)[0])
        hw = cn_hw.pool_average_fp8(window, cn_hw.fp8_values(kind), count, kind)
        ok &= model == want and hw == want
    checks.append(("FP8 average pooling of NaN, infinities, negative zeros and a tiny negative mean", ok))
    return checks


POOL_SPECIALS = {"int8": [], "e4m3": [0x7F, 0xFF, 0x00, 0x80, 0x7E, 0xFE, 0x01, 0x81, 0x08],
                 "e5m2": [0x7F, 0xFF, 0x7C, 0xFC, 0x7D, 0x00, 0x80, 0x7B, 0xFB, 0x01, 0x81]}


def pool_block(rng, kind, height, width):
    if kind == "int8":
        return rng.integers(-128, 128, (height, width, 8)).astype(np.int8)
    block = rng.integers(0, 256, (height, width, 8)).astype(np.uint8)
    specials = np.array(POOL_SPECIALS[kind], np.uint8)
    chosen = rng.random((height, width, 8)) < 0.15
    return np.where(chosen, rng.choice(specials, (height, width, 8)), block).astype(np.uint8)


def hw_pool(block, valid, window, stride, pads, out_size, average, count_padded, zero_point, kind):
    """Pools a block with the post-processor of cn_hw, the block placed in the GLB of node 0 and its rows and
    columns past the valid extent cut."""
    height, width, _ = block.shape
    d = cn_desc.Descriptor()
    d.mac_mode = {"int8": cn_hw.MODE_INT8, "e4m3": cn_hw.MODE_E4M3, "e5m2": cn_hw.MODE_E5M2}[kind]
    d.pooling = True
    d.ppu.zero_point = zero_point
    d.pool = cn_desc.Pool(average=average, window=window, stride=stride, count_padded=count_padded,
                          top=pads[0], left=pads[1], in_width=width, in_height=height,
                          out_width=out_size[1], out_height=out_size[0],
                          cut_columns=width - valid[1], cut_rows=height - valid[0])
    glb = np.zeros(1 << 16, np.uint8)
    glb[:block.size] = block.view(np.uint8).ravel()
    cn_hw.pool_run(d, 0, 0, glb)
    start = height * width * 8
    out = glb[start:start + out_size[0] * out_size[1] * 8].reshape(out_size[0], out_size[1], 8)
    return out.view(np.int8) if kind == "int8" else out


def check_pooling_reference():
    """Pooling of cn_model and cn_hw against pool_reference, a loop over each output byte written from the
    Post-processor text, in every format, both kinds, windows 2 and 3, strides 1 to 3 and padding counted
    or not. The block holds rows and columns past its valid extent, whose bytes (NaN among them) must be
    treated as padding. cn_model, which pools a layer's valid output, gets the valid part alone, and cn_hw
    gets the whole block with the rows and columns past the valid extent cut."""
    rng = np.random.default_rng(33)
    checks = []
    forms = [("max", False, False), ("average", True, False), ("average counting padding", True, True)]
    for kind in ("int8", "e4m3", "e5m2"):
        for name, average, count_padded in forms:
            for window in (2, 3):
                for stride in (1, 2, 3):
                    model_ok = hw_ok = True
                    draws = 0
                    while draws < 10:
                        valid = (int(rng.integers(1, 10)), int(rng.integers(1, 10)))
                        pads = [int(p) for p in rng.integers(0, window, 4)]   # top, left, bottom, right
                        out_size = ((valid[0] + pads[0] + pads[2] - window) // stride + 1,
                                    (valid[1] + pads[1] + pads[3] - window) // stride + 1)
                        if min(out_size) < 1:
                            continue
                        draws += 1
                        block = pool_block(rng, kind, valid[0] + int(rng.integers(0, 4)),
                                           valid[1] + int(rng.integers(0, 4)))
                        zero_point = int(rng.integers(-128, 128)) if kind == "int8" else 0
                        want = np.array(pool_reference.pool(block, valid, window, stride, pads[:2], out_size,
                                                            average, count_padded, zero_point, kind))
                        want = want.astype(np.int8 if kind == "int8" else np.uint8)
                        inner = np.ascontiguousarray(block[:valid[0], :valid[1]])
                        if average:
                            model = cn_model.avg_pool(inner[None], window, stride, tuple(pads[:2]), out_size,
                                                      zero_point, count_padded, kind)
                        else:
                            model = cn_model.max_pool(inner[None], window, stride, tuple(pads[:2]), out_size, kind)
                        model_ok &= np.array_equal(model[0], want)
                        hw = hw_pool(block, valid, window, stride, pads[:2], out_size, average, count_padded,
                                     zero_point, kind)
                        hw_ok &= np.array_equal(hw, want)
                    label = f"{kind} {name} pooling {window}x{window} stride {stride}"
                    checks.append((f"cn_model {label} matches the loop of the Post-processor text", model_ok))
                    checks.append((f"cn_hw {label} matches the loop of the Post-processor text", hw_ok))
    return checks


def unit_checks():
    checks = [("requantization rounds half to even", check_rounding())]
    checks += check_int4() + check_fp8_decode() + check_fp8_encode() + check_fp8_products() + check_fp32_add()
    checks += check_fp8_accumulation() + check_fp8_output() + check_pooling() + check_fp8_average()
    checks += check_pooling_reference()
    checks += decode_faults() + mapper_refusals() + round_trip() + hazards()
    return checks


def order_checks(case_dir):
    """An FP8 layer whose partial sums cancel must give other outputs when one PE adds every product."""
    data = np.load(case_dir / "tensors.npz")
    checks = []
    for key in data.files:
        if not key.endswith(".layer"):
            continue
        name = key[:-len(".layer")]
        layer = json.loads(str(data[key]))
        if not layer.get("quant", {}).get("cancel") or "pool" in layer:
            continue
        kind = layer["format"]
        x, w = data[f"{name}.x"], data[f"{name}.w"]
        if layer["kind"] == "fc":
            whole = cn_model.fp8_matmul_acc(x, w, kind)
        else:
            shape = layer["shape"]
            whole = cn_model.fp8_conv_acc(x, w, kind, (shape.get("stride", 1),) * 2, (shape.get("dilation", 1),) * 2,
                                          tuple(shape["pads"]), cn_model.layer_groups(layer),
                                          int(data[f"{name}.pad_value"]))
        clamp = data[f"{name}.clamp"]
        y = cn_model.fp8_output(whole, data[f"{name}.bias"], data[f"{name}.scale"], clamp[0], clamp[1], kind)
        checks.append((f"{case_dir.name} {name}: the order of the split sum shows in the outputs",
                       bool((y != data[f"{name}.y"]).any())))
    return checks


def zero_weight_checks(case_dir, count):
    """A case whose layers set "zero_weight_specials" must make zero weights meet NaN or infinite iacts in cn_hw.

    Its output must also change when cn_hw forms those products as IEEE 754 does, so the case sees the rule.
    """
    data = np.load(case_dir / "tensors.npz")
    wanted = any(json.loads(str(data[key])).get("quant", {}).get("zero_weight_specials")
                 for key in data.files if key.endswith(".layer"))
    if not wanted:
        return []
    cn_hw.Cluster.ieee_zero_products = True
    try:
        errors = Host(case_dir).run()
    except (cn_hw.ModelError, ValueError) as error:
        errors = [f"model error: {error}"]
    finally:
        cn_hw.Cluster.ieee_zero_products = False
    mismatches = [error for error in errors if "DRAM bytes differ" in error]
    return [(f"{case_dir.name}: {count} products of a zero weight and a NaN or infinite iact", count > 0),
            (f"{case_dir.name}: IEEE 754 zero-weight products change the output "
             f"({mismatches[0].split(',')[0] if mismatches else 'no change'})", bool(mismatches))]


def case_descriptors(case_dir, dram):
    """The descriptor words of every layer of a case, from its layer_kind lines."""
    words = []
    for line in (case_dir / "script.txt").read_text().splitlines():
        fields = line.split("#")[0].split()
        if fields[:1] == ["layer_kind"]:
            words.append((int(fields[1], 16), cn_desc.bytes_to_words(dram.read(int(fields[1], 16), 512))))
    return words


def resume_checks(case_dir):
    """A layer that pools across row tiles, preempted and resumed in cn_hw, writes what an uninterrupted run does.

    The layer gives way before its first row tile, after it, in the middle
    and before its last one, each time with the global buffer overwritten.
    Leaving out the row tile that each resume computes again must change the
    output, so the check sees the recomputed tile.
    """
    base = cn_hw.Dram()
    base.load_hex(case_dir / "dram.hex")
    checks = []
    for address, words in case_descriptors(case_dir, base):
        d = cn_desc.unpack(words)
        if not (d.pooling and d.pool.cross):
            continue
        whole = copy.deepcopy(base)
        cn_hw.run_descriptor(words, whole)
        rows = d.tile_counts[1]
        stops = sorted({0, 1, rows // 2, rows - 1} & set(range(rows)))
        resumed = copy.deepcopy(base)
        cn_hw.run_preempted(words, resumed, stops, seed=rows)
        label = f"{case_dir.name} layer at {address:x}: resumed at row tiles {stops} of {rows}"
        checks.append((f"{label}, output as uninterrupted", resumed.pages == whole.pages))
        if rows > 1:
            without = copy.deepcopy(base)
            cn_hw.run_preempted(words, without, stops, seed=rows, replay=False)
            checks.append((f"{label}, the recomputed row tiles show in the output", without.pages != whole.pages))
    return checks


def element_pad_checks(case_dir):
    """An FP8 layer with element pad bytes and NaN input bytes must give the same outputs when its loads read the
    rounded-up channels from the next pixel, because those bytes meet zero weights, whose products are -0."""
    data = np.load(case_dir / "tensors.npz")
    layers = [json.loads(str(data[key])) for key in data.files if key.endswith(".layer")]
    if not any("nan" in layer.get("quant", {}).get("specials", []) for layer in layers):
        return []
    base = cn_hw.Dram()
    base.load_hex(case_dir / "dram.hex")
    checks = []
    for address, words in case_descriptors(case_dir, base):
        d = cn_desc.unpack(words)
        if d.mac_mode not in (cn_hw.MODE_E4M3, cn_hw.MODE_E5M2) or not any(s.elem_pad for s in d.loads):
            continue
        padded = copy.deepcopy(base)
        cn_hw.run_descriptor(words, padded)
        for stream in d.loads:
            stream.elem_pad = 0
        neighbours = copy.deepcopy(base)
        cn_hw.run_descriptor(d.pack(), neighbours)
        checks.append((f"{case_dir.name} layer at {address:x}: the next pixel's bytes in the padded channels "
                       "leave the output unchanged", padded.pages == neighbours.pages))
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
    not_modelled = known_failed = 0
    known = {line.split()[0] for line in KNOWN_ISSUES.read_text().splitlines()
             if line.strip() and not line.startswith("#")}
    for case_dir in sorted(p for p in args.cases.iterdir() if (p / "script.txt").exists()):
        for label, ok in order_checks(case_dir) + resume_checks(case_dir) + element_pad_checks(case_dir):
            print(f"{'PASS' if ok else 'FAIL'} {label}")
            passed += ok
            failed += not ok
        reason = not_modelled_reason(case_dir / "script.txt")
        if reason:
            not_modelled += 1
            print(f"NOT MODELLED {case_dir.name}: {reason}")
            continue
        cn_hw.Cluster.zero_weight_specials = 0
        try:
            errors = Host(case_dir).run()
        except (cn_hw.ModelError, ValueError) as error:
            errors = [f"model error: {error}"]
        for label, ok in zero_weight_checks(case_dir, cn_hw.Cluster.zero_weight_specials):
            print(f"{'PASS' if ok else 'FAIL'} {label}")
            passed += ok
            failed += not ok
        if errors and case_dir.name in known:
            known_failed += 1
            print(f"KNOWN ISSUE FAILED {case_dir.name}: " + "; ".join(errors))
        elif errors:
            failed += 1
            print(f"FAIL {case_dir.name}: " + "; ".join(errors))
        else:
            passed += 1
            print(f"PASS {case_dir.name}")
    if known_failed:
        print(f"{known_failed} known issues failed")
    if not_modelled:
        print(f"{not_modelled} cases not modelled, checked on the instance against the layer model only")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
