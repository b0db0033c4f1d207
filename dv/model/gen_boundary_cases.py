import argparse
import copy
import json
import re
import sys
from pathlib import Path

import numpy as np

import cn_desc
import cn_hw
import cn_mapper
import gen_cases
import gen_dma_cases
import gen_random
from gen_dma_cases import BANK_ROW_STEP, NODE_ROW_STEP, PERF_PREEMPTIONS, Case, dma_layer

CASE_DIR = gen_cases.CASE_DIR
GENERATOR = "dv/model/gen_boundary_cases.py"
ELEMENT_BYTES = (1, 2, 3, 4, 5, 7, 8, 9, 13, 14, 15, 16, 17, 23, 24, 31, 32, 33, 40, 47)
ECC_ARM_DOUBLE = gen_dma_cases.ECC_ARM_DOUBLE
BEATS_PER_BURST = 8
COARSE_OFFSETS = (0, 800, 20)     # doorbell offsets of a coarse sweep, as start, stop and step
SWEEP_MAX_TILE_CYCLES = 600
CODE_LOAD_ERROR = 4
CODE_ECC = 6
CTX_TILE = 0x188
CTX_STATE = 0x18C
RING_SAVE = 0x118


# RANDOM LOAD STREAMS

def random_stream(case, glb_base, tiles=1, static=False, streaming=False, row_gaps=True, limit=False):
    """An unaligned stream of random element size, pad bytes, counts and strides, and its DRAM data."""
    rng = case.rng
    e = int(rng.choice(ELEMENT_BYTES))
    s = cn_desc.Stream(enable=True, static=static, streaming=streaming and not static, elem_bytes=e)
    if e > 1 and rng.random() < 0.35:
        s.elem_pad = int(rng.integers(1, min(e, 16)))
    s.pad_value = int(rng.integers(0, 256))
    data = e - s.elem_pad
    s.count1, s.count2, s.count3 = int(rng.integers(1, 7)), int(rng.integers(1, 5)), int(rng.integers(1, 3))
    s.stride1 = data + int(rng.integers(0, 9))
    s.stride2 = s.count1 * s.stride1 + int(rng.integers(0, 41))
    s.stride3 = s.count2 * s.stride2 + int(rng.integers(0, 41))
    s.glb_stride2 = (s.count1 * e + 15) // 16 + (int(rng.integers(0, 2)) if row_gaps else 0)
    s.glb_stride3 = s.count2 * s.glb_stride2
    span = (s.count3 - 1) * s.stride3 + (s.count2 - 1) * s.stride2 + (s.count1 - 1) * s.stride1 + data
    if not static:
        # at least a block between tiles, so that every tile has reads of its own to wait on
        s.tile_stride = [span + 32 + int(rng.integers(0, 41)), 0, 0, 0]
    length = (tiles - 1) * s.tile_stride[0] + span
    s.dram_base = case.data(length, int(rng.integers(0, 32)))
    if limit:
        s.limit = s.dram_base + int(rng.integers(1, length + 1))
    s.glb_base = glb_base
    return s


def stream_rows(s):
    return s.count3 * s.glb_stride3


def tile_blocks(s, tile):
    """Blocks one stream requests for a tile, in order."""
    glb = np.zeros(cn_hw.GLB_BYTES, dtype=np.uint8)
    t = [0] * 4 if s.static else cn_hw.tile_indices(tile, [1 << 16, 1, 1, 1])
    return cn_hw.run_load(s, t, tile % 2, cn_hw.Dram(), glb, [])


def copy_layer(case, node=None, glb_row=None):
    """One tile of one to three random streams into consecutive rows of a node, stored back as 16-byte rows."""
    rng = case.rng
    node = int(rng.integers(0, 8)) if node is None else node
    row = int(rng.integers(0, 1200)) if glb_row is None else glb_row
    d = dma_layer(1 << node)
    first = node * NODE_ROW_STEP + row
    rows = 0
    streams = int(rng.integers(1, 4))
    for k in range(streams):
        static = bool(rng.random() < 0.4)
        s = random_stream(case, first + rows, static=static, streaming=bool(rng.random() < 0.5), row_gaps=False,
                          limit=bool(rng.random() < 0.15))
        d.loads[k] = s
        rows += stream_rows(s)
    d.store = cn_desc.Stream(enable=True, elem_bytes=16, count1=rows, stride1=16, glb_base=first)
    d.store.dram_base = case.output(16 * rows)
    case.expect_copy(d)
    return d


def cut_layer(case, node, tiles, streaming, per_tile=1):
    """Per-tile random streams from row 0x40 of the node and a static random stream at row 0x400."""
    rng = case.rng
    d = dma_layer(1 << node, tiles)
    row = node * NODE_ROW_STEP + 0x40 + int(rng.integers(0, 16))
    for k in range(per_tile):
        s = random_stream(case, row, tiles, streaming=streaming)
        d.loads[k] = s
        row += stream_rows(s)
    d.loads[2] = random_stream(case, node * NODE_ROW_STEP + 0x400, static=True)
    return d


# FAMILY A: LAYERS CUT SHORT

class CutCase(Case):
    def __init__(self, name, seed):
        super().__init__(name, seed)
        self.completed = 0
        self.preemptions = 0

    def write(self, out_root):
        super().write(out_root)
        for path in (out_root / self.name).iterdir():
            path.write_text(path.read_text().replace("dv/model/gen_dma_cases.py", GENERATOR, 1))

    def follow(self, rings, after=()):
        """One or two copy layers, each on a ring drawn from rings, after the cut layer."""
        rng = self.rng
        for _ in range(1 if rng.random() < 0.6 else 2):
            r = int(rng.choice(rings))
            same = rng.random() < 0.5 and after
            b = copy_layer(self, *(after if same else ()))
            b_desc = self.descriptor(b)
            self.script += [f"# copy layer on ring {r}, {b.store.count1} rows stored at {b.store.dram_base:x}",
                            f"entry {r} layer {b_desc:x} 0 0", f"doorbell {r}",
                            f"wait_ring {r} 400000", f"expect_ring_state {r} 0"]
            self.completed += 1

    def fault_record(self, r, a_desc, code, checks):
        self.script += [*checks, f"reg_expect 044 {a_desc:x} ffffffff", "reg_expect 048 0 ffffffff",
                        f"expect_fault {code} {r}", "reg_expect 040 0 80000000", f"clear_ring {r}",
                        "clear_errors", "wait_idle 20000", "reg_expect 00c 1 1"]

    def cut_by_fault(self, a_desc, code, armed, checks, node, row):
        """Either a copy layer queued behind the cut one on a lower ring, or software clears first."""
        rng = self.rng
        if rng.random() < 0.5:
            r = int(rng.integers(0, 3))
            behind = int(rng.integers(r + 1, 4))
            b = copy_layer(self, node if rng.random() < 0.5 else None, row & 0xFFF if rng.random() < 0.5 else None)
            b_desc = self.descriptor(b)
            self.script += [f"entry {r} layer {a_desc:x} 0 0", f"entry {behind} layer {b_desc:x} 0 0",
                            f"doorbell {r}", *armed, f"doorbell {behind}",
                            f"wait_ring {r} 400000", f"expect_ring_state {r} 4",
                            f"wait_ring {behind} 400000", f"expect_ring_state {behind} 0"]
            self.completed += 1
            self.fault_record(r, a_desc, code, checks)
            self.follow(range(4))
        else:
            r = int(rng.integers(0, 4))
            self.script += [f"entry {r} layer {a_desc:x} 0 0", f"doorbell {r}", *armed,
                            f"wait_ring {r} 400000", f"expect_ring_state {r} 4"]
            self.fault_record(r, a_desc, code, checks)
            self.follow([r, r, int(rng.integers(0, 4))], (node, row & 0xFFF))

    def finish(self):
        self.script += [f"reg_expect 088 {self.completed:x} ffffffff",
                        f"reg_expect {PERF_PREEMPTIONS:x} {self.preemptions:x} ffffffff", "check_dram"]


def setup(case):
    gen_dma_cases.setup(case, range(4))


def cut_load_error(name, seed, repeats):
    """SLVERR on a random block of a random tile load of a layer of random unaligned streams."""
    case = CutCase(name, seed)
    rng = case.rng
    setup(case)
    for k in range(repeats):
        node, tiles = int(rng.integers(0, 8)), int(rng.integers(3, 10))
        a = cut_layer(case, node, tiles, bool(rng.random() < 0.75), int(rng.integers(1, 3)))
        tile = int(rng.integers(0, tiles))
        stream = a.loads[int(rng.integers(0, 2))] if a.loads[1].enable else a.loads[0]
        blocks = tile_blocks(stream, tile)
        block = int(rng.choice(blocks))
        a_desc = case.descriptor(a)
        low = int(rng.choice([1, 5, 20, 60, 120, 250, 400, 600]))
        first = max(block - (BEATS_PER_BURST - 1) * 32, block & ~0xFFF)
        case.script += [
            f"# repeat {k}: node {node}, {tiles} tiles, SLVERR at {block:x} in tile {tile}",
            f"latency {low} {low + int(rng.integers(0, 400))}",
            f"backpressure {int(rng.choice([0, 0, 10, 30]))}",
            f"read_error {block:010x} 20 slverr",
        ]
        case.cut_by_fault(a_desc, CODE_LOAD_ERROR, [],
                          [f"reg_expect_range 04c {first:x} {block:x} ffffffff", "reg_expect 050 0 ffffffff"],
                          node, stream.glb_base)
    case.finish()
    return case


def cut_ecc(name, seed, repeats):
    """A double-bit error on a row of a random streaming load, read by a weight source that no PE takes."""
    case = CutCase(name, seed)
    rng = case.rng
    setup(case)
    for k in range(repeats):
        node, tiles = int(rng.integers(0, 8)), int(rng.integers(3, 9))
        a = cut_layer(case, node, tiles, True)
        s = a.loads[0]
        source = a.sources[cn_desc.PLANE_WEIGHT0]
        source.enable, source.streaming, source.base = True, True, s.glb_base & 0xFFF
        source.counts, source.strides = [1, 1, 1, stream_rows(s)], [0, 0, 0, 1]
        a.routes[cn_desc.PLANE_WEIGHT0][node] = node
        tile = int(rng.integers(1, tiles))
        case.trim(s.dram_base, min(tiles, tile + 2) * s.tile_stride[0])
        run_rows = (s.count1 * s.elem_bytes + 15) // 16
        row = s.glb_base + (tile % 2) * BANK_ROW_STEP + int(rng.integers(0, min(4, run_rows)))
        # Armed at a read that only this tile makes, so that the tile before has finished writing this half.
        earlier = set(tile_blocks(s, tile - 1))
        marker = next(b for b in tile_blocks(s, tile) if b not in earlier)
        a_desc = case.descriptor(a)
        low = int(rng.choice([80, 120, 200, 300, 500]))
        case.script += [
            f"# repeat {k}: node {node}, {tiles} tiles, uncorrectable row {row:x} in tile {tile}",
            f"latency {low} {low + int(rng.integers(0, 300))}",
            f"backpressure {int(rng.choice([0, 0, 10]))}",
        ]
        armed = [f"wait_read ecc{k} {marker:010x} 400000", f"reg_write 0a4 {row:x}",
                 f"reg_write 0a0 {ECC_ARM_DOUBLE:x}"]
        checks = ["reg_expect 0a0 0 1", f"reg_expect 068 {row:x} 7fff", "reg_expect 04c 0 ffffffff"]
        case.cut_by_fault(a_desc, CODE_ECC, armed, checks, node, s.glb_base)
    case.finish()
    return case


def cut_preempt(name, seed, repeats):
    """A streaming layer of random unaligned loads preempted by a copy layer on a higher ring."""
    case = CutCase(name, seed)
    rng = case.rng
    setup(case)
    for k in range(repeats):
        node, tiles = int(rng.integers(0, 8)), int(rng.integers(12, 21))
        a = cut_layer(case, node, tiles, True, int(rng.integers(1, 3)))
        low_ring = int(rng.integers(1, 4))
        high_ring = int(rng.integers(0, low_ring))
        tile = int(rng.integers(1, tiles - 8))
        stream = a.loads[0]
        earlier = set(tile_blocks(stream, tile - 1))
        marker = int(rng.choice([b for b in tile_blocks(stream, tile) if b not in earlier]))
        b = copy_layer(case, node if rng.random() < 0.6 else None, (stream.glb_base & 0xFFF) if rng.random() < 0.5 else None)
        a_desc, b_desc = case.descriptor(a), case.descriptor(b)
        low = int(rng.choice([20, 60, 120, 250, 400, 600]))
        # The doorbell comes before the loads of eight more tiles can have returned, so the layer always gives way.
        delay = int(rng.integers(0, low))
        case.script += [
            f"# repeat {k}: ring {low_ring} on node {node}, {tiles} tiles, ring {high_ring} {delay} cycles "
            f"after a read of tile {tile}",
            f"latency {low} {low + int(rng.integers(0, 300))}",
            f"backpressure {int(rng.choice([0, 0, 10, 30]))}",
            f"entry {low_ring} layer {a_desc:x} 0 0",
            f"doorbell {low_ring}",
            f"wait_read cut{k} {marker:010x} 400000",
            f"wait {delay}",
            f"entry {high_ring} layer {b_desc:x} 0 0",
            f"doorbell {high_ring}",
            f"wait_ring {high_ring} 400000",
            f"expect_ring_state {high_ring} 0",
            f"wait_ring {low_ring} 400000",
            f"expect_ring_state {low_ring} 0",
            f"reg_expect {CTX_STATE + 0x10 * low_ring:x} 0 10000",
        ]
        case.completed += 2
        case.preemptions += 1
        case.follow(range(4), (node, stream.glb_base & 0xFFF))
    case.finish()
    return case


# LAYER CASES

def model_check(case_dir):
    """Runs every layer entry of the script on cn_hw in order and compares expect.hex."""
    dram = cn_hw.Dram()
    dram.load_hex(case_dir / "dram.hex")
    for line in (case_dir / "script.txt").read_text().splitlines():
        words = line.split("#")[0].split()
        if len(words) >= 4 and words[0] == "entry" and words[2] == "layer":
            address = int(words[3], 16)
            d = cn_desc.unpack(cn_desc.bytes_to_words(dram.read(address, cn_desc.DESC_WORDS * 4)))
            if cn_hw.check_descriptor(d):
                raise SystemExit(f"{case_dir.name}: descriptor at {address:x} fails at decode")
            cn_hw.LayerRun(d, dram).run()
    for line in (case_dir / "expect.hex").read_text().splitlines():
        if line.startswith("#"):
            continue
        address, data, mask = line.split()
        address, data, mask = int(address, 16), int(data, 16).to_bytes(32, "little"), int(mask, 16)
        seen = dram.read(address, 32)
        if any(mask >> i & 1 and seen[i] != data[i] for i in range(32)):
            return False
    return True


def trial(layer, seed):
    tensors = gen_cases.make_tensors(layer, np.random.default_rng(seed))
    return cn_mapper.map_layer("trial", layer, tensors, cn_mapper.DramAllocator(0x100000))


def draw_mapped(rng, drawers, formats, accept):
    for _ in range(gen_random.DRAW_ATTEMPTS):
        layer = drawers[int(rng.integers(len(drawers)))](rng, str(rng.choice(formats)))
        if layer is None or "pool" in layer:
            continue
        try:
            mapping = trial(layer, 1)
        except (cn_mapper.MappingError, cn_hw.ModelError):
            continue
        if accept(mapping):
            return layer, mapping
    raise RuntimeError("no accepted layer")


def write_spec(name, spec, out_root):
    gen_cases.build_spec(name, spec, out_root, f"generated by {GENERATOR} from {name}")
    (out_root / name / "tensors.npz").unlink()
    return out_root / name


# FAMILY B: DOORBELLS ACROSS A TILE START

def bursts(blocks):
    """Bursts of the DMA, as lists of blocks, from blocks in request order."""
    out = []
    for b in blocks:
        if out and b == out[-1][-1] + 32 and len(out[-1]) < BEATS_PER_BURST and b & 0xFFF:
            out[-1].append(b)
        else:
            out.append([b])
    return out


def load_blocks(d, n):
    glb = np.zeros(cn_hw.GLB_BYTES, dtype=np.uint8)
    if n < 0:
        return [b for s in d.loads if s.enable and s.static
                for b in cn_hw.run_load(s, [0] * 4, 0, cn_hw.Dram(), glb, [])]
    t = cn_hw.tile_indices(n, d.tile_counts)
    return [b for s in d.loads if s.enable and not s.static
            for b in cn_hw.run_load(s, t, n % 2, cn_hw.Dram(), glb, [])]


def sweep_points(d, k):
    """The trigger, a new block of the last burst of tile k - 1, and the anchor, the first block of the last
    burst of tile k, or None when the tile loads give no such blocks."""
    seen = set(load_blocks(d, -1))
    for n in range(k - 1):
        seen.update(load_blocks(d, n))
    before = bursts(load_blocks(d, k - 1))
    current = load_blocks(d, k)
    if not before or not current:
        return None
    trigger = [b for b in before[-1] if b not in seen]
    last = bursts(current)[-1]
    anchor = last[0]
    if not trigger or anchor in before[-1] or current.index(anchor) != len(current) - len(last):
        return None
    return trigger[-1], anchor, len(last)


def region_of(block, mapping, name):
    """The part of a block inside its region, as a template address and a length."""
    for region, (start, length) in mapping.regions.items():
        if start < block + 32 and block < start + length:
            address = max(block, start)
            return f"{{{name}.{region}.addr+{address - start:x}}} {block + 32 - address:x}"
    raise RuntimeError(f"{block:x} lies in no region")


def tile_code(d, n):
    return sum(t << 8 * level for level, t in enumerate(cn_hw.tile_indices(n, d.tile_counts)))


def sweep_case(name, seed, last, offsets=range(*COARSE_OFFSETS)):
    """Doorbells of ring 0 at every cycle offset around the start of one tile of a multi-tile conv."""
    rng = np.random.default_rng(seed)
    drawers = [gen_random.draw_conv, gen_random.draw_channel_tiles, gen_random.draw_channel_tiles]
    while True:
        layer, mapping = draw_mapped(
            rng, drawers, ("int8", "int8", "int4", "e4m3"),
            lambda m: 3 <= m.tiles <= 6 and max(m.steps_per_tile, m.fill_per_tile) <= SWEEP_MAX_TILE_CYCLES)
        d = mapping.descriptor
        if last:
            k = mapping.tiles - 1
        else:
            k = int(rng.integers(1, mapping.tiles - 1))
        points = sweep_points(d, k)
        if points:
            break
    trigger, anchor, beats = points
    ring = int(rng.integers(1, 4))
    urgent = {"kind": "conv", "shape": {"H": 1, "W": 2, "C": 16, "M": 8, "R": 1, "S": 1, "stride": 1,
                                        "pads": [0, 0, 0, 0]},
              "quant": {"pad_value": 0, "zero_point": int(rng.integers(-8, 9))},
              "mapping": {"nodes": 1, "rows": 1, "strip": 2}}
    saved = d.psum_write.enable
    save_bytes = 32 * bin(d.node_mask).count("1") * int(np.prod(d.psum_write.counts)) if saved else 32
    tiles = mapping.tiles + 1
    written = cn_hw.LayerRun(d, cn_hw.Dram())
    written.run()
    urgent_run = cn_hw.LayerRun(trial(urgent, 1).descriptor, cn_hw.Dram())
    urgent_run.run()
    output_bytes = written.bytes_written + urgent_run.bytes_written
    # a coarse sweep also rings after later tiles have started, so it allows any tile up to the last
    bound = tile_code(d, k if last else k + 1 if offsets.step == 1 else mapping.tiles - 1)
    slow = 300 + 2 * max(mapping.steps_per_tile, mapping.fill_per_tile)
    script = [
        "# not modelled: cn_hw has no preemption, context registers or read timing",
        f"# Tile {k} of {mapping.tiles} ({'the last' if last else 'a middle tile'}). Reads take 10 cycles except",
        f"# those issued after the last burst of tile {k - 1}, which take {slow}, so that tile {k} waits for its own",
        f"# load. Ring 0 is rung {offsets.start} to {offsets.stop - 1} cycles after the first beat of the last burst "
        f"({beats} beats)",
        f"# of that load, in steps of {offsets.step}. The layer gives way with CTX_TILE on the first tile that did not "
        "start, or completes,",
        "# and either way runs every tile once.",
        "backpressure 0",
        "reg_write 008 1",
        f"ring 0 {{ring0}} 4",
        f"ring {ring} {{ring{ring}}} 4",
    ]
    if saved:
        script += [f"reg_write {RING_SAVE + 0x20 * ring:X} {{save}}", f"reg_write {RING_SAVE + 4 + 0x20 * ring:X} 0"]
    for n in offsets:
        script += [
            f"# doorbell {n} cycles after the first beat of the last burst of tile {k}",
            "latency 10 10",
            "reg_write 0D0 1",
            "mark_reg t0 08C",
            "mark_count w0 strobe_bytes",
            "mark start",
            f"entry {ring} layer {{a.desc}} 0 1",
            "entry 0 layer {b.desc} 0 1",
            f"doorbell {ring}",
            f"wait_read_after start trigger {region_of(trigger, mapping, 'a')} 100000",
            f"latency {slow} {slow}",
            f"wait_rdata_after trigger data {region_of(anchor, mapping, 'a')} 100000",
            "host_delay 0",
            f"wait_until data {n}",
            "doorbell 0 db",
            "host_delay 3",
            "latency 10 10",
            "report_cycles data db",
            "wait_ring 0 400000",
            "expect_ring_state 0 0",
            f"wait_ring {ring} 400000",
            f"expect_ring_state {ring} 0",
            "reg_expect 040 0 80000000",
            "mark_reg t1 08C",
            f"expect_delta t0 t1 {tiles}",
            "reg_expect 388 2 FFFFFFFF",
            f"reg_expect 390 {tiles:X} FFFFFFFF",
            "reg_expect_range 398 0 1 FFFFFFFF",
            "mark_reg preempted 398",
            "report_mark preempted",
            f"mark_reg ctx_tile {CTX_TILE + 0x10 * ring:X}",
            "report_mark ctx_tile",
            f"reg_expect_range {CTX_TILE + 0x10 * ring:X} 0 {bound:X} FFFFFFFF",
            f"reg_expect {CTX_STATE + 0x10 * ring:X} 0 10000",
        ]
        # A save adds its own writes, so the written bytes are compared only for a layer without one.
        if not saved:
            script += ["mark_count w1 strobe_bytes", f"expect_delta w0 w1 {output_bytes}"]
        script.append("check_dram")
    spec = {"seed": int(rng.integers(1, 1 << 31)), "layers": {"a": layer, "b": urgent},
            "completes": ["a", "b"], "script": script}
    if saved:
        spec["buffers"] = {"save": save_bytes}
    return spec, {"tile": k, "tiles": mapping.tiles, "saved": saved, "layer": layer}


def check_sweep(case_dir, tile):
    """The trigger and anchor of the written script are those of the layer's own descriptor."""
    dram = cn_hw.Dram()
    dram.load_hex(case_dir / "dram.hex")
    lines = (case_dir / "script.txt").read_text().splitlines()
    address = next(int(line.split()[3], 16) for line in lines if line.startswith("entry") and " 0 layer" not in line)
    d = cn_desc.unpack(cn_desc.bytes_to_words(dram.read(address, cn_desc.DESC_WORDS * 4)))
    trigger, anchor, _ = sweep_points(d, tile)
    seen = {}
    for line in lines:
        words = line.split()
        if words and words[0] in ("wait_read_after", "wait_rdata_after"):
            seen[words[0]] = int(words[3], 16) & ~31
    if seen != {"wait_read_after": trigger, "wait_rdata_after": anchor}:
        raise RuntimeError(f"{case_dir.name}: the script waits on {seen}, the descriptor gives {trigger:x} {anchor:x}")


def sweep_outcomes(log):
    """(offset, preempted, CTX_TILE) of every run of a sweep log."""
    runs, current = [], {}
    for line in log.read_text().splitlines():
        words = line.split()
        if line.startswith("cycles data..db = "):
            current = {"offset": int(words[3])}
        elif line.startswith("mark preempted = "):
            current["preempted"] = int(words[3])
        elif line.startswith("mark ctx_tile = ") and "preempted" in current:
            runs.append((current["offset"], current["preempted"], int(words[3])))
            current = {}
    return runs


def fine_window(log, margin=8):
    """Offsets around the first change of outcome in a coarse sweep, or None when the outcome never changes."""
    runs = sweep_outcomes(log)
    # a run that did not give way leaves the record of the run before, so it counts by its preemption alone
    outcome = [(p, c if p else None) for _, p, c in runs]
    for j in range(1, len(runs)):
        if outcome[j] != outcome[0]:
            return range(max(0, runs[j - 1][0] - margin), runs[j][0] + margin + 1)
    return None


# FAMILY C: SINGLE-COPY OUTPUTS UNDER SLOW STORES

def draw_wide_output(rng, number_format):
    """A row-stationary 1 x 1 conv over eight nodes with 1 to 16 KiB of output a tile."""
    strip = int(rng.choice([8, 16]))
    layer = {"kind": "conv",
             "shape": {"H": int(rng.integers(1, 3)), "W": strip * int(rng.integers(2, 5)), "C": int(rng.choice([8, 16])),
                       "M": int(rng.choice([128, 256, 384, 512])), "R": 1, "S": 1, "stride": 1, "pads": [0, 0, 0, 0]},
             "quant": {"pad_value": 0, "zero_point": int(rng.integers(-8, 9))},
             "mapping": {"nodes": 8, "dataflow": "row stationary", "group": 1, "blocks": 8, "strip": strip}}
    return gen_random.with_format(layer, rng, "int8" if number_format == "int4" else number_format)


PLAIN_OUTPUT = [{"word": 56, "clear_bits": 0x4}, {"word": 122, "clear_bits": 0x2000}]


def slow_script(rng, names, rings, tiles, regions):
    low = int(rng.choice([20, 100, 300, 600]))
    script = [
        f"latency {low} {low + int(rng.integers(0, 400))}",
        f"backpressure {int(rng.integers(90, 99))}",
        f"backpressure_r {int(rng.choice([0, 0, 10]))}",
        "reg_write 008 1",
    ]
    script += [f"ring {r} {{ring{r}}} 4" for r in sorted(set(rings))]
    held = False
    for name, r, count, region in zip(names, rings, tiles, regions):
        hold = rng.random() < 0.4
        held |= hold
        script += [f"mark_reg {name}0 08C"]
        if hold:
            script += [f"hold_writes {region}"]
        script += [f"entry {r} layer {{{name}.desc}} 0 1", f"doorbell {r}"]
        if hold:
            script += [f"wait {int(rng.integers(2000, 20000))}", "release_writes"]
        script += [f"wait_ring {r} 4000000", f"expect_ring_state {r} 0", f"mark_reg {name}1 08C",
                   f"expect_delta {name}0 {name}1 {count}"]
    script += ["reg_expect 040 0 80000000", f"reg_expect 088 {len(names):x} ffffffff", "check_dram"]
    if held:
        script.insert(0, "# not modelled: cn_hw has no write responses to hold")
    return script


def plain_output_case(name, seed, out_root):
    """Convolutions of several tiles whose output region and store are made plain after mapping."""
    rng = np.random.default_rng(seed)
    drawers = [gen_random.draw_conv, gen_random.draw_channel_tiles, gen_random.draw_row_stationary,
               draw_wide_output, draw_wide_output, draw_wide_output]
    for _ in range(20):
        layers = {}
        tiles = []
        for j in range(int(rng.integers(1, 4))):
            layer, mapping = draw_mapped(rng, drawers, ("int8", "int8", "int4", "e4m3", "e5m2"),
                                         lambda m: 2 <= m.tiles <= 12 and m.descriptor.ppu.enable
                                         and m.descriptor.ppu.out_streaming and m.descriptor.store.streaming)
            layer["corrupt"] = PLAIN_OUTPUT
            layers[f"layer{j}"] = layer
            tiles.append(mapping.tiles)
        names = list(layers)
        rings = [int(rng.integers(0, 4)) for _ in names]
        script = slow_script(rng, names, rings, tiles, [f"{{{n}.output}}" for n in names])
        spec = {"seed": int(rng.integers(1, 1 << 31)), "layers": layers, "completes": names, "script": script}
        case_dir = write_spec(name, spec, out_root)
        if model_check(case_dir):
            return spec
    raise RuntimeError(f"{name}: no plain-output layers that cn_hw runs exactly")


def glb_psum_case(name, seed, out_root):
    """A 1 x 1 conv on one PE whose drained psums end in the GLB psum region, stored from both banks."""
    rng = np.random.default_rng(seed)
    for _ in range(200):
        number_format = str(rng.choice(["int8", "int4"]))
        lanes = gen_random.lanes_of(number_format)
        strip, columns, rows = int(rng.integers(2, 8)), int(rng.integers(1, 4)), int(rng.integers(2, 6))
        c = int(rng.integers(1, 17)) if number_format == "int8" else int(rng.choice([3, 16]))
        layer = {"kind": "conv", "format": number_format,
                 "shape": {"H": rows, "W": strip * columns, "C": c, "M": lanes, "R": 1, "S": 1, "stride": 1,
                           "pads": [0, 0, 0, 0]},
                 "quant": {"pad_value": 0, "zero_point": int(rng.integers(-4, 5))},
                 "mapping": {"nodes": 1, "rows": 1, "strip": strip, "width_tiles": columns}}
        if number_format == "int8":
            del layer["format"]
        try:
            tensors = gen_cases.make_tensors(layer, rng)
            dram = cn_mapper.DramAllocator(gen_dma_cases.BASE + 4 * gen_cases.RING_BYTES)
            mapping = cn_mapper.map_layer("psums", layer, tensors, dram)
        except (cn_mapper.MappingError, cn_hw.ModelError):
            continue
        d = copy.deepcopy(mapping.descriptor)
        if d.tile_counts != [columns, rows, 1, 1] or d.tile_reduce_mask or d.pe_mask != 1:
            continue
        break
    else:
        raise RuntimeError(f"{name}: no psum layer mapped")
    per_pixel = lanes // 8
    words = per_pixel * strip
    psum_row = int(rng.integers(1024, 2048 - words))
    tiles = columns * rows
    tile_bytes = 2 * words * 16
    out_addr = dram.take(tiles * tile_bytes, 256)
    desc_addr = dram.take(cn_desc.DESC_WORDS * 4, 512)

    d.drain_dest = cn_desc.DRAIN_GLB
    d.ppu.enable = False
    d.psum_write = cn_desc.Nest(True, psum_row, [1, 1, 1, words], [0, 0, 0, 1])
    s = cn_desc.Stream(enable=True, elem_bytes=16, dram_base=out_addr, glb_base=psum_row)
    s.count1, s.count2, s.count3 = words, 2, 1
    s.glb_stride2 = BANK_ROW_STEP
    s.stride1, s.stride2 = 16, words * 16
    s.tile_stride = [tile_bytes, columns * tile_bytes, 0, 0]
    d.store = s
    packed = d.pack()

    image = gen_cases.Image()
    image.write(desc_addr, cn_desc.words_to_bytes(packed))
    for address, data in mapping.images:
        image.write(address, data)
    image.write(out_addr, bytes([gen_cases.OUTPUT_FILL]) * (tiles * tile_bytes))

    # Word p * per_pixel + h of a tile holds accumulators 8h to 8h + 7 of pixel p, lanes 0 to 3 in bank 0.
    acc = np.asarray(tensors["acc"], np.int64)
    expected = image.copy()
    for n in range(tiles):
        column, row = n % columns, n // columns
        for p in range(strip):
            for h in range(per_pixel):
                values = acc[0, row, column * strip + p, 8 * h:8 * h + 8].astype(np.int32).view(np.uint8)
                at = out_addr + n * tile_bytes + (p * per_pixel + h) * 16
                expected.write(at, bytes(values[:16]))
                expected.write(at + words * 16, bytes(values[16:]))

    model = cn_hw.Dram()
    for address, block in image.blocks.items():
        model.write(address, bytes(block))
    decoded = cn_desc.unpack(packed)
    if cn_hw.check_descriptor(decoded):
        raise RuntimeError(f"{name}: descriptor fails at decode")
    for n in range(tiles):
        cn_hw.LayerRun(decoded, model).run(n, n + 1)
    length = tiles * tile_bytes
    if model.read(out_addr, length) != bytes(expected.blocks[a & ~31][a & 31]
                                             for a in range(out_addr, out_addr + length)):
        raise RuntimeError(f"{name}: cn_hw stores other psum rows than the layer model")

    ring = int(rng.integers(0, 4))
    script = slow_script(rng, ["psums"], [ring], [tiles], [f"{out_addr:x} {length:x}"])
    values = {f"ring{r}": f"{gen_dma_cases.BASE + r * gen_cases.RING_BYTES:x}" for r in range(4)}
    values["psums.desc"] = f"{desc_addr:x}"
    script = [re.sub(r"\{([\w.]+)\}", lambda m: values[m.group(1)], line) for line in script]

    title = f"generated by {GENERATOR}, case {name}, seed {seed}"
    case_dir = out_root / name
    case_dir.mkdir(parents=True, exist_ok=True)
    image.write_hex(case_dir / "dram.hex", title)
    gen_cases.write_expect(case_dir / "expect.hex", expected, set(range(out_addr, out_addr + length)), title)
    readable = [(gen_dma_cases.BASE, 4 * gen_cases.RING_BYTES), (desc_addr, cn_desc.DESC_WORDS * 4)]
    readable += [area for region, area in mapping.regions.items() if region != "output"]
    with open(case_dir / "writable.txt", "w") as f:
        f.write(f"# {title}\n{out_addr:010x} {length:x}\n")
    with open(case_dir / "readable.txt", "w") as f:
        f.write(f"# {title}\n")
        for address, size in sorted(readable):
            f.write(f"{address:010x} {size:x}\n")
    header = [f"# {title}", f"# {number_format.upper()} 1 x 1 conv, C = {c}, {rows} row tiles by {columns} strips of "
              f"{strip}, psum rows {psum_row} to {psum_row + words - 1} of node 0 as the final destination",
              f"layer_kind {desc_addr:x} conv"]
    (case_dir / "script.txt").write_text("\n".join(header + script) + "\n")
    return case_dir


# RUNS

def family_cases(seed, families, out_root, counts):
    """Writes the cases of one seed and prints one line per case."""
    written = []
    base = seed * 1000
    if "cut" in families:
        for k, build in enumerate((cut_load_error, cut_ecc, cut_preempt)):
            case = build(f"cut_{build.__name__[4:]}_s{seed}", base + k, counts["repeats"])
            case.write(out_root)
            written.append(case.name)
    if "sweep" in families:
        for k in range(counts["sweeps"]):
            last = k % 2 == 0
            name = f"sweep_{'last' if last else 'middle'}_s{seed}_{k}"
            offsets = counts["offsets"]
            if counts["calibration"]:
                offsets = fine_window(counts["calibration"] / f"{name}.log")
                if offsets is None:
                    print(f"{name}: the coarse sweep gave one outcome at every offset, no fine sweep written")
                    continue
            spec, info = sweep_case(name, base + 100 + k, last, offsets)
            check_sweep(write_spec(name, spec, out_root), info["tile"])
            print(f"{name}: tile {info['tile']} of {info['tiles']}, save {info['saved']}, "
                  f"{info['layer']['shape']} {info['layer']['mapping']} {info['layer'].get('format', 'int8')}")
            written.append(name)
    if "slow" in families:
        for k in range(counts["slow"]):
            if k % 2 == 0:
                name = f"slow_plain_s{seed}_{k}"
                spec = plain_output_case(name, base + 200 + k, out_root)
                print(f"{name}: " + ", ".join(f"{layer['shape']} {layer['mapping']}"
                                              for layer in spec["layers"].values()))
            else:
                name = f"slow_glb_psum_s{seed}_{k}"
                glb_psum_case(name, base + 200 + k, out_root)
            written.append(name)
    return written


SUITE_SWEEPS = (("boundary_sweep_last", 4104, True), ("boundary_sweep_middle", 4105, False),
                ("boundary_sweep_last_psum", 2100, True))


def suite(scratch, calibration):
    """The cases proposed for dv/tests/cases, from fixed seeds.

    Without calibration logs only the coarse sweeps are written, to scratch, so that they can be run first.
    """
    if calibration is None:
        for name, seed, last in SUITE_SWEEPS:
            spec, info = sweep_case(name, seed, last)
            check_sweep(write_spec(name, spec, scratch), info["tile"])
            print(f"{name}: coarse sweep written to {scratch}")
        return
    cut_load_error("boundary_cut_load_error", 4101, 10).write(CASE_DIR)
    cut_ecc("boundary_cut_ecc", 4102, 10).write(CASE_DIR)
    cut_preempt("boundary_cut_preempt", 4103, 6).write(CASE_DIR)
    for name, seed, last in SUITE_SWEEPS:
        offsets = fine_window(calibration / f"{name}.log")
        if offsets is None:
            raise RuntimeError(f"{name}: the coarse sweep gave one outcome at every offset")
        spec, info = sweep_case(name, seed, last, offsets)
        check_sweep(write_spec(name, spec, scratch), info["tile"])
        spec["script"].insert(0, f"# generated by {GENERATOR} --suite, offsets {offsets.start} to "
                                 f"{offsets.stop - 1} around the change of outcome of a coarse sweep")
        (CASE_DIR / f"{name}.json").write_text(json.dumps(spec, indent=2) + "\n")
        print(f"{name}: tile {info['tile']} of {info['tiles']}, offsets {offsets.start} to {offsets.stop - 1}")
    spec = plain_output_case("boundary_slow_plain", 4106, scratch)
    spec["script"].insert(0, f"# generated by {GENERATOR} --suite")
    (CASE_DIR / "boundary_slow_plain.json").write_text(json.dumps(spec, indent=2) + "\n")
    glb_psum_case("boundary_slow_glb_psum", 4107, CASE_DIR)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, default=Path("build/boundary"))
    parser.add_argument("--families", nargs="*", default=["cut", "sweep", "slow"])
    parser.add_argument("--repeats", type=int, default=10)
    parser.add_argument("--sweeps", type=int, default=2)
    parser.add_argument("--slow", type=int, default=4)
    parser.add_argument("--offsets", type=int, nargs=3, default=list(COARSE_OFFSETS),
                        help="doorbell offsets of the sweeps, as start, stop and step")
    parser.add_argument("--calibration", type=Path,
                        help="logs of a coarse sweep, whose first change of outcome places the fine sweep")
    parser.add_argument("--suite", action="store_true", help="write the proposed cases into dv/tests/cases")
    args = parser.parse_args()
    if args.suite:
        suite(args.out, args.calibration)
        return 0
    names = family_cases(args.seed, args.families, args.out,
                         {"repeats": args.repeats, "sweeps": args.sweeps, "slow": args.slow,
                          "offsets": range(*args.offsets), "calibration": args.calibration})
    print(f"{len(names)} cases written to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
