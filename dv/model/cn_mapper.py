import dataclasses
import functools
import itertools
import math
from dataclasses import dataclass, field

import numpy as np

import cn_desc
import cn_hw
import cn_model
from cn_desc import Descriptor, SeqLevel, PeIds

BANK_ROWS = 2048
NODE_ROW_STEP = 1 << 12           # node field of a global row address
BEAT_BYTES = 32
MACS_PER_CYCLE = 1024
COUNT_TRAFFIC = True              # the shape sweep maps without walking the loads


class MappingError(Exception):
    pass


class GlbBudgetError(MappingError):
    pass


class TileLevelError(MappingError):
    pass


# MEMORY ALLOCATION

class DramAllocator:
    """Regions with a free block after each, so that a read past the end of one never lands in the next."""

    def __init__(self, base):
        self.next = base

    def take(self, size, align=4096):
        self.next = (self.next + align - 1) // align * align
        address = self.next
        self.next += size + BEAT_BYTES
        return address


class GlbAllocator:
    """Local rows of one node, the same layout in every node. Streaming regions take both banks."""

    def __init__(self):
        self.used = [0, 0]
        self.regions = []

    def take(self, name, rows, streaming):
        if streaming:
            base = max(self.used)
            self.used = [base + rows, base + rows]
        else:
            bank = 0 if self.used[0] <= self.used[1] else 1
            base = self.used[bank]
            self.used[bank] += rows
            base |= bank << 11
        if max(self.used) > BANK_ROWS:
            raise GlbBudgetError(f"GLB budget exceeded by region {name}: {max(self.used)} rows of {BANK_ROWS}")
        self.regions.append((name, base, rows, streaming))
        return base


# TENSOR PACKING

def pack_int4_weights_blocked(w):
    """(M, C, R, S) INT4 values to blocks of 16 output channels, entry (r, s, c) holding W[16m+k][c][r][s] as
    nibble k. Channels beyond M are zero nibbles, which is the rule for an odd channel count."""
    m, c, r, s = w.shape
    blocks = (m + 15) // 16
    padded = np.zeros((blocks * 16, c, r, s), dtype=np.int64)
    padded[:m] = w
    return cn_model.pack_int4(padded.reshape(blocks, 16, c, r, s).transpose(0, 3, 4, 2, 1)).tobytes()


def pack_int4_fc_weights(w, tiles, nodes, pes):
    """(N, K) INT4 values to entry pairs (k, k+1) of 16-output blocks, as pack_fc_weights does for eight."""
    n, k = w.shape
    blocks = np.asarray(w, np.int64).reshape(tiles, nodes, pes // 2, 2, 16, k // 2, 2)
    return cn_model.pack_int4(np.ascontiguousarray(blocks.transpose(0, 5, 2, 1, 3, 6, 4))).tobytes()


def int4_depthwise_entries(taps):
    """(taps, 16) INT4 values to two entries per tap of eight channels in bytes 0-3, bytes 4-7 zero."""
    packed = cn_model.pack_int4(np.asarray(taps, np.int64).reshape(-1, 2, 8))
    return np.concatenate([packed, np.zeros_like(packed)], axis=-1).reshape(-1, 16)


def pack_params(bias, multiplier, shift, channels):
    records = bytearray(8 * channels)
    for k in range(len(bias)):
        records[8 * k:8 * k + 4] = int(bias[k]).to_bytes(4, "little", signed=True)
        records[8 * k + 4:8 * k + 6] = int(multiplier[k]).to_bytes(2, "little")
        records[8 * k + 6] = int(shift[k])
    return bytes(records)


def pack_fc_weights(w, tiles, nodes, pes):
    """(N, K) int8 to entry pairs (k, k+1) of eight-output blocks, 16 bytes each.

    Within a tile the pairs run in (k pair, PE pair, node, PE) order, so a
    32-byte beat fills two rows of one node and the next beat goes to another
    node. The DMA walks one run per cycle and writes one row per bank per
    cycle, and only runs of a whole beat into alternating banks keep it at a
    beat per cycle.
    """
    n, k = w.shape
    blocks = w.reshape(tiles, nodes, pes // 2, 2, 8, k // 2, 2)
    return np.ascontiguousarray(blocks.transpose(0, 5, 2, 1, 3, 6, 4)).tobytes()


def pack_fc_params(records, tiles, nodes):
    """Parameter records of a tile in 32-byte pieces, (piece, node) order, as the weights."""
    pieces = np.frombuffer(records, dtype=np.uint8).reshape(tiles, nodes, -1, 32)
    return np.ascontiguousarray(pieces.transpose(0, 2, 1, 3)).tobytes()


# NUMBER FORMATS

MAC_MODES = {"int8": cn_hw.MODE_INT8, "int4": cn_hw.MODE_INT4, "e4m3": cn_hw.MODE_E4M3, "e5m2": cn_hw.MODE_E5M2}
FP8_FORMATS = ("e4m3", "e5m2")


def layer_format(tensors):
    return tensors.get("format", "int8")


def layer_params(tensors, channels):
    """Parameter records: int32 bias, multiplier and shift, or in the FP8 modes binary32 bias and scale."""
    if layer_format(tensors) in ("e4m3", "e5m2"):
        records = np.zeros((channels, 2), dtype="<f4")
        records[:len(tensors["bias"]), 0] = tensors["bias"]
        records[:len(tensors["scale"]), 1] = tensors["scale"]
        return records.tobytes()
    return pack_params(tensors["bias"], tensors["multiplier"], tensors["shift"], channels)


def set_output_format(d, tensors):
    """MAC mode and the post-processor's zero point and clamp fields."""
    d.mac_mode = MAC_MODES[layer_format(tensors)]
    ppu = d.ppu
    if d.mac_mode in (cn_hw.MODE_E4M3, cn_hw.MODE_E5M2):
        ppu.zero_point = 0
        ppu.clamp_min, ppu.clamp_max = (int(np.int8(np.uint8(b))) for b in tensors["clamp"])
    else:
        ppu.zero_point = tensors["zero_point"]
        ppu.clamp_min, ppu.clamp_max = tensors["clamp"]


# POOLING

def set_pooling(d, pool, block, out, groups, sparse=False, rows=None, valid=None):
    """Pooling fields for a block of (height, width) pixels of groups units each, from a case's pooling record.

    rows, when given, is the (origin, skip, extra) of windows that cross the
    row tiles on tile level 1 (pooled_rows). valid, when given, is the
    (height, width) of the block that the store keeps, the height at the last
    row tile and the width at every tile. The pass takes the rest as padding.
    """
    if pool["window"] not in (2, 3) or pool["stride"] not in (1, 2, 3):
        raise MappingError("the pooling fields hold windows of 2 or 3 and strides of 1 to 3")
    d.pooling = True
    p = d.pool
    p.average = pool["kind"] == "avg"
    p.window, p.stride = pool["window"], pool["stride"]
    p.top, p.left = pool.get("pads", (0, 0))
    p.count_padded = pool.get("count_padded", False)
    p.groups = groups
    p.sparse = sparse
    p.in_height, p.in_width = block
    p.out_height, p.out_width = out
    if valid:
        p.cut_rows, p.cut_columns = block[0] - valid[0], block[1] - valid[1]
        if not (0 <= p.cut_rows < block[0] and 0 <= p.cut_columns < block[1]):
            raise MappingError("the valid extent of a pooled block must hold at least one pixel")
    if rows:
        p.cross = True
        p.top, p.skip_first, p.extra_last = rows


def pooled_rows(pool, rows_per_tile, tiles):
    """Pooled rows of a middle row tile and the (origin, skip, extra) of windows that cross row tiles.

    Tile t pools the windows whose last row lies in its block. With a = k - 1
    - top pad, a middle tile holds rows_per_tile / stride of them, the first
    of which starts origin = (a // stride) * stride + top pad rows above the
    block. The first tile leaves out the a // stride windows above the
    layer, and the last one adds the windows that reach into the bottom pad.
    Windows that tile the rows (window equal to stride, no top pad) need
    none of this and give None.
    """
    window, stride = pool["window"], pool["stride"]
    top = tuple(pool.get("pads", (0, 0)))[0]
    out_rows = pool["out"][0]
    if tiles == 1 and rows_per_tile % stride:
        # one row tile pads its block on every side, as the layer does
        return out_rows, None
    if rows_per_tile % stride:
        raise MappingError("pooled rows per tile must be whole: rows per tile a multiple of the pooling stride")
    per_tile = rows_per_tile // stride
    if window == stride and top == 0:
        if out_rows != tiles * per_tile:
            raise MappingError("pooled output size does not match the aligned windows")
        return per_tile, None
    reach = window - 1 - top
    if reach < 0:
        raise MappingError("the pooling top pad must leave a row of the layer in the first window")
    lag = reach // stride
    origin = lag * stride + top
    extra = out_rows - tiles * per_tile + lag
    if origin > rows_per_tile:
        raise MappingError("a pooling window reaches back more than one row tile")
    if not 0 <= extra <= 3 or lag > 3 or (tiles == 1 and extra + per_tile <= lag):
        raise MappingError("pooled output rows do not match the row tiles")
    if tiles > 1 and lag >= per_tile:
        # a store stream of no element is not defined
        raise MappingError("the first row tile of a pooled layer would store no pooled row")
    return per_tile, (origin, lag, extra)


def pooled_extent(pool, out_rows):
    """Output rows of a pooled layer that its windows read."""
    top = tuple(pool.get("pads", (0, 0)))[0]
    return max(1, min(out_rows, (pool["out"][0] - 1) * pool["stride"] - top + pool["window"]))


def pooled_columns(pool, out_cols):
    """Output columns of a pooled layer that its windows read."""
    left = tuple(pool.get("pads", (0, 0)))[1]
    return max(1, min(out_cols, (pool["out"][1] - 1) * pool["stride"] - left + pool["window"]))


def pool_fits(pool, out_rows, rows_per_tile):
    """Whether the windows of a pooled layer fit row tiles of rows_per_tile rows."""
    try:
        pooled_rows(pool, rows_per_tile, -(-pooled_extent(pool, out_rows) // rows_per_tile))
    except MappingError:
        return False
    return True


# MAPPING RESULT

@dataclass
class Mapping:
    name: str
    descriptor: Descriptor
    regions: dict = field(default_factory=dict)      # name: (DRAM address, bytes)
    images: list = field(default_factory=list)        # (DRAM address, bytes)
    macs: int = 0
    tiles: int = 0
    steps_per_tile: int = 0
    fill_per_tile: int = 0
    read_bytes: int = 0
    write_bytes: int = 0
    tile_limit: int = 0
    glb_rows: int = 0
    rf_entries: tuple = (0, 0, 0)                     # iact, weight, psum
    tile_read_bytes: int = 0                          # largest per-tile load
    notes: list = field(default_factory=list)
    chosen: dict = field(default_factory=dict)        # mapping keys the planner chose

    @property
    def compute_cycles(self):
        return self.tiles * max(self.steps_per_tile, self.fill_per_tile)

    @property
    def ideal_cycles(self):
        return max(self.compute_cycles, self.read_bytes // BEAT_BYTES)

    @property
    def mac_units(self):
        d = self.descriptor
        if d.mac_mode == cn_hw.MODE_INT4 and not d.elementwise:
            return 2 * MACS_PER_CYCLE
        return MACS_PER_CYCLE // 2 if d.mac_mode in (cn_hw.MODE_E4M3, cn_hw.MODE_E5M2) else MACS_PER_CYCLE

    def report(self):
        utilization = self.macs / (self.mac_units * self.ideal_cycles)
        compute_utilization = self.macs / (self.mac_units * self.compute_cycles)

        bound = self.read_bytes // BEAT_BYTES
        return (f"{self.name}: {self.tiles} tiles x {self.steps_per_tile} MAC cycles, "
                f"compute {self.compute_cycles} cycles ({compute_utilization:.1%}), "
                f"ideal {self.ideal_cycles} cycles, {self.macs} MACs, ideal utilization {utilization:.1%}, "
                f"read {self.read_bytes} B (bound {bound} cycles), write {self.write_bytes} B, "
                f"GLB {self.glb_rows} of {BANK_ROWS} rows per bank, "
                f"RF iact {self.rf_entries[0]}/{cn_hw.IACT_DEPTH} weight {self.rf_entries[1]}/{cn_hw.WEIGHT_DEPTH} "
                f"psum {self.rf_entries[2]}/{cn_hw.PSUM_DEPTH}, "
                f"tile load {self.tile_read_bytes // BEAT_BYTES} cycles against {self.steps_per_tile} MAC cycles, "
                f"multicast ok"
                + (f", tile limit {self.tile_limit} ok" if self.tile_limit else "")
                + "".join(f", load {i} element pad {s.elem_pad}" for i, s in enumerate(self.descriptor.loads)
                          if s.enable and s.elem_pad)
                + ", modes " + ", ".join(f"{plane} {mode}" for plane, mode in plane_modes(self.descriptor).items()))


def new_mapping(name, tensors, regions, images):
    """A mapping with its DRAM regions and images, the input image added unless the input is placed already."""
    mp = Mapping(name, Descriptor(), regions=regions, images=list(images))
    if "x_addr" not in tensors:
        mp.images.append((regions["input"][0], tensors["x"].tobytes()))
    return mp


# LEGALITY

def check_multicast(d):
    """No PE may run more than its register-file depth ahead of another PE in one plane's fill order."""
    cluster = cn_hw.Cluster(d)
    for plane in range(4):
        pes = [pe for (p, pe) in cluster.take if p == plane]
        counts = [cluster.take[plane, pe].sum(axis=1) for pe in pes]
        if not pes:
            continue
        running = np.cumsum(np.stack(counts), axis=1)
        takers = running[:, -1] > 0
        if takers.sum() < 2:
            continue
        lead = running[takers].max(axis=0) - running[takers].min(axis=0)
        depth = cn_hw.WEIGHT_DEPTH if plane < 2 else cn_hw.IACT_DEPTH
        if lead.max() > depth:
            raise MappingError(f"plane {plane}: one PE runs {lead.max()} entries ahead of another")
    return cluster


def check_mapping(m, nodes, tile_limit):
    d = m.descriptor
    code = cn_hw.check_descriptor(d)
    if code:
        raise MappingError(f"descriptor fails decode with fault {code}")
    cluster = check_multicast(d)
    if not cluster.flow_check(d.routes, nodes):
        raise MappingError("the fill and sequencer deadlock")
    m.steps_per_tile = cluster.steps * (2 if d.mac_mode in (cn_hw.MODE_E4M3, cn_hw.MODE_E5M2) else 1)
    held_iact = int((cluster.iact_index - cluster.iact_head[:-1]).max()) + 1
    held_weight = int((cluster.weight_index - cluster.weight_head[:-1]).max()) + 1
    m.rf_entries = (held_iact, held_weight, int(cluster.psum_entry.max()) + 1)
    if held_iact > cn_hw.IACT_DEPTH or held_weight > cn_hw.WEIGHT_DEPTH:
        raise MappingError(f"a step reads {held_iact} iact or {held_weight} weight entries ahead of the head")
    group = 1 << d.group_log2
    groups = len({pe // group for pe in cluster.enabled})
    tile_cycles = m.steps_per_tile + int(cluster.drain.sum()) * groups // 2 + cn_hw.TILE_OVERHEAD
    if tile_limit and tile_cycles > tile_limit:
        raise MappingError(f"tile of about {tile_cycles} cycles exceeds TILE_LIMIT {tile_limit}")
    m.tile_limit = tile_limit


def count_traffic(m):
    """Bytes the DMA reads and writes for the layer, by the block rule of the load walk."""
    if not COUNT_TRAFFIC:
        return
    d = m.descriptor
    tiles = int(np.prod(d.tile_counts))
    blocks = 0
    per_tile = [0] * tiles
    for s in d.loads:
        if not s.enable:
            continue
        for n in ([0] if s.static else range(tiles)):
            t = cn_hw.tile_indices(n, d.tile_counts)
            start = blocks
            previous = None
            runs = [elements for _, elements in cn_hw.stream_runs(s, t, n % 2)]
            if s.slice:
                # level 3 innermost: for i2, for i1, for i3
                grid = [runs[i3 * s.count2:(i3 + 1) * s.count2] for i3 in range(s.count3)]
                runs = [[grid[i3][i2][i1] for i1 in range(s.count1) for i3 in range(s.count3)]
                        for i2 in range(s.count2)]
            for elements in runs:
                for a in elements:
                    data = s.elem_bytes - s.elem_pad
                    read = 0 if a is None else data if not s.limit else min(data, s.limit - a)
                    if read <= 0:
                        continue
                    for block in range(a >> 5, ((a + read - 1) >> 5) + 1):
                        if block != previous:
                            blocks += 1
                            previous = block
            if not s.static:
                per_tile[n] += blocks - start
    m.tile_read_bytes = BEAT_BYTES * max(per_tile)
    m.read_bytes = BEAT_BYTES * blocks + cn_desc.DESC_WORDS * 4 + 32
    s = d.store
    m.write_bytes = 0
    for n in range(tiles):
        t = cn_hw.tile_indices(n, d.tile_counts)
        if cn_hw.tile_first_last(t, d.tile_counts, d.tile_reduce_mask)[1]:
            count2 = s.short_rows if s.short_rows and t[s.short_level] == s.short_index else s.count2
            m.write_bytes += s.count1 * count2 * s.count3 * s.elem_bytes


# PLACEMENT

SNAKE = [0, 1, 2, 3, 7, 6, 5, 4]   # neighbouring nodes, row 0 eastwards then row 1 westwards


@dataclass
class Placement:
    """Where the output-channel blocks and input-channel slices of a convolution run.

    Node n computes output block block_of[n] over input slice slice_of[n],
    reads its iacts from iact_source[n] and sends its psums to psum_next[n]
    when it is not the last of its chain. slice_nodes[k] holds slice k in its GLB.
    """
    mode: str
    nodes: list
    block_of: dict
    slice_of: dict
    iact_source: dict
    psum_next: dict
    slice_nodes: list
    ends: list                    # last node of each chain, in block order


def place_conv(groups, chain, mode):
    if chain == 1:
        nodes = list(range(groups))
        return Placement("broadcast", nodes, {n: n for n in nodes}, {n: 0 for n in nodes},
                         {n: 0 for n in nodes}, {}, [0], nodes)
    if groups == 1 and chain in (2, 4, 8) and mode in (None, "high bandwidth"):
        order = SNAKE[:chain] if chain == 8 else list(range(chain))
        nodes = sorted(order)
        return Placement("high bandwidth", nodes, {n: 0 for n in nodes}, {n: n for n in nodes},
                         {n: n for n in nodes}, dict(zip(order, order[1:])), nodes, [order[-1]])
    if chain == 2 and groups == 4 and mode == "interleaved multicast":
        # Alternate nodes of each row hold slice 0 and 1, fed from nodes 0 and 5.
        nodes = list(range(8))
        slice_of = {n: (n // 4 + n % 4) % 2 for n in nodes}
        sources = [0, 5]
        return Placement(mode, nodes, {n: n // 2 for n in nodes}, slice_of,
                         {n: sources[slice_of[n]] for n in nodes}, {n + 1: n for n in range(0, 8, 2)},
                         sources, [0, 2, 4, 6])
    if chain == 2 and groups <= 4 and mode in (None, "grouped multicast"):
        # Row r holds slice r and is fed from its first node; chains run down the columns.
        nodes = [r * 4 + c for r in range(2) for c in range(groups)]
        return Placement("grouped multicast", nodes, {n: n % 4 for n in nodes}, {n: n // 4 for n in nodes},
                         {n: n // 4 * 4 for n in nodes}, {c: c + 4 for c in range(groups)}, [0, 4],
                         [4 + c for c in range(groups)])
    if chain == 4 and groups == 2 and mode in (None, "grouped multicast"):
        # Column c holds slice c and is fed from row 0; chains run along the rows.
        nodes = list(range(8))
        return Placement("grouped multicast", nodes, {n: n // 4 for n in nodes}, {n: n % 4 for n in nodes},
                         {n: n % 4 for n in nodes}, {n: n + 1 for n in nodes if n % 4 != 3}, [0, 1, 2, 3],
                         [3, 7])
    raise MappingError(f"no placement of {groups} output blocks by a chain of {chain} in mode {mode}")


def place_grouped(nodes, groups):
    """Node n computes output block n. The nodes of one group are neighbours, and
    the first of them holds the group's input slice and feeds the others."""
    per_group = nodes // groups
    if nodes % groups or (per_group > 1 and 4 % per_group):
        raise MappingError(f"{groups} groups do not split {nodes} nodes into rows or row segments")
    members = list(range(nodes))
    sources = {n: n // per_group * per_group for n in members}
    mode = "high bandwidth" if per_group == 1 else "grouped multicast"
    return Placement(mode, members, {n: n for n in members}, {n: 0 for n in members}, sources, {},
                     sorted(set(sources.values())), members)


def node_grid(nodes):
    """The nodes as first + a * step_a + b * step_b, a inner, in sorted order."""
    nodes = sorted(nodes)
    first = nodes[0]
    if len(nodes) == 1:
        return first, (1, 0), (1, 0)
    step = nodes[1] - first
    if nodes == [first + i * step for i in range(len(nodes))]:
        return first, (len(nodes), step), (1, 0)
    columns = sorted({n % 4 for n in nodes})
    rows = sorted({n // 4 for n in nodes})
    if nodes == [r * 4 + c for r in rows for c in columns] and columns == list(range(columns[0], columns[-1] + 1)):
        return first, (len(columns), 1), (len(rows), 4 * (rows[-1] - rows[0]) if len(rows) > 1 else 0)
    raise MappingError(f"nodes {nodes} do not form a grid a load can walk")


def block_copies(place):
    """The nodes of a placement as first + b * block_step + k * copy_step, computing block b.

    Returns first, (blocks, block_step) and (copies, copy_step), for a load
    that writes each block's part to every node that computes it.
    """
    nodes = sorted(place.nodes)
    first = nodes[0]
    blocks = len(set(place.block_of[n] for n in nodes))
    copies = len(nodes) // blocks
    for block_step, copy_step in itertools.product(range(8), repeat=2):
        walk = {first + b * block_step + k * copy_step: b for b in range(blocks) for k in range(copies)}
        if sorted(walk) == nodes and all(place.block_of[n] == b for n, b in walk.items()):
            return first, (blocks, block_step), (copies, copy_step)
    raise MappingError(f"the blocks of nodes {nodes} do not form a grid a load can walk")


def linear_nodes(nodes, what):
    if len(nodes) > 1 and any(b - a != nodes[1] - nodes[0] for a, b in zip(nodes, nodes[1:])):
        raise MappingError(f"the {what} nodes {nodes} are not evenly spaced")
    return nodes[1] - nodes[0] if len(nodes) > 1 else 0


def plane_mode(table):
    """Name of the network mode a routing table expresses."""
    pairs = [(d, s) for d, s in enumerate(table) if s is not None]
    if not pairs:
        return "unused"
    if all(d == s for d, s in pairs):
        return "high bandwidth"
    sources = {s for _, s in pairs}
    if len(sources) == 1 and len(pairs) > 1:
        return "broadcast"
    groups = {s: [d for d, t in pairs if t == s] for s in sources}
    if all(len(g) == 1 for g in groups.values()):
        return "chain" if len(pairs) > 1 else "unicast"
    lines = all(len({d // 4 for d in g}) == 1 or len({d % 4 for d in g}) == 1 for g in groups.values())
    return "grouped multicast" if lines else "interleaved multicast"


def psum_mode(table):
    pairs = [(d, s) for d, s in enumerate(table) if s is not None]
    if not pairs:
        return "own"
    ends = {d for d, _ in pairs} - {s for _, s in pairs}
    return "one chain" if len(ends) == 1 else f"{len(ends)} chains"


def plane_modes(d):
    weight = [plane_mode(d.routes[p]) for p in (cn_desc.PLANE_WEIGHT0, cn_desc.PLANE_WEIGHT1)]
    iact = [plane_mode(d.routes[p]) for p in (cn_desc.PLANE_IACT0, cn_desc.PLANE_IACT1)]
    return {"weight": " and ".join(dict.fromkeys(m for m in weight if m != "unused")) or "unused",
            "iact": " and ".join(dict.fromkeys(m for m in iact if m != "unused")) or "unused",
            "psum": psum_mode(d.routes[cn_desc.PLANE_PSUM])}


def pack_weights_placed(w, placement, ct, split, m_tiles=1, groups=1, channels=None, lanes=8, window=None,
                        params=None):
    """(M, C, R, S) int8 to the (r, s, c) entries of each node, in (tile, node) order.

    Entry (r, s, c) of node n holds W[8b+i][c'][r][s] in byte i, with b the
    node's output block and c' the channel c of the node's slice in that tile.
    With a window, block b takes channels from b * window on instead. With
    params, each node's part is followed by the parameter record of its block.
    """
    m, c, r, s = w.shape
    blocks = (m + lanes - 1) // lanes
    padded = np.zeros((blocks * lanes, channels or c, r, s), dtype=np.int8)
    padded[:m, :c] = w
    chain = len(placement.slice_nodes)
    parts = []
    for m_tile, tile in itertools.product(range(m_tiles), range(split)):
        for n in sorted(placement.nodes):
            block = m_tile * groups + placement.block_of[n]
            first = (tile * chain + placement.slice_of[n]) * ct if window is None else block * window
            part = np.ascontiguousarray(padded[lanes * block:lanes * block + lanes, first:first + ct].transpose(2, 3, 1, 0))
            # INT4 entries hold 16 channels two per byte, with zero nibbles past the channel count
            parts.append((cn_model.pack_int4(part) if lanes == 16 else part).tobytes())
            if params is not None:
                parts.append(params[block])
    return b"".join(parts)


def dense_group_weights(w, groups, channels):
    """(M, C / groups, R, S) grouped weights as (M, channels, R, S), zero outside each group's input channels."""
    m, cg = w.shape[:2]
    dense = np.zeros((m, channels) + w.shape[2:], dtype=w.dtype)
    mg = m // groups
    for g in range(groups):
        dense[g * mg:(g + 1) * mg, g * cg:(g + 1) * cg] = w[g * mg:(g + 1) * mg]
    return dense


# CONVOLUTION, WEIGHT STATIONARY

@functools.lru_cache(maxsize=4096)
def share_search(m_total, width, units, m_tiles=None):
    """The fewest output-channel tiles, at least m_tiles, whose units share M equally, or None."""
    first = m_tiles or -(-m_total // (width * units))
    for tiles in range(first, (m_tiles or 256) + 1):
        blocks = units * tiles
        if blocks == 1:
            continue
        for share in range(-(-m_total // blocks), width + 1):
            step, rest = divmod(m_total - share, blocks - 1)
            if not rest and 1 <= step <= share:
                return tiles, share, step
    return None


def channel_shares(m_total, lanes, groups, m_tiles=None):
    """Output-channel tiles, channels per node and the channel step from one node's share to the next.

    Every node of every tile stores the same number of channels. When M does
    not split evenly, the shares overlap by a few channels, which two nodes
    then compute and store with equal values, so the last share ends at M.
    """
    if m_total <= lanes:
        return 1, m_total, lanes
    shares = share_search(m_total, lanes, groups, m_tiles)
    if shares is None:
        raise MappingError(f"{m_total} output channels do not split into equal shares of at most {lanes} "
                           f"over {groups} nodes")
    return shares


def channel_tiles(m_total, lanes, groups, m_tiles=None):
    """Output-channel tiles, channels per node, the step from node to node and the step from tile to tile.

    When the equal shares of channel_shares need more tiles than whole
    blocks would, the nodes of a tile keep whole shares and the last tile
    starts early instead, overlapping the tile before it.
    """
    tiles, share, step = channel_shares(m_total, lanes, groups, m_tiles)
    least = m_tiles or -(-m_total // (lanes * groups))
    if tiles == least or groups * lanes > m_total:
        return tiles, share, step, groups * step
    for fewer in range(least, tiles):
        for whole in range(lanes, 0, -1):
            for node_step in range(whole, 0, -1):
                span = whole + (groups - 1) * node_step
                tile_step, rest = divmod(m_total - span, fewer - 1)
                if span <= m_total and not rest and 1 <= tile_step <= span:
                    return fewer, whole, node_step, tile_step
    return tiles, share, step, groups * step


def share_blocks(weights, tensors, blocks, lanes, share, step, starts=None):
    """Weights and parameter records as whole blocks of lanes, block b holding channels b * step onwards.

    starts, when given, holds the first channel of each block instead. Lanes
    past a node's share get zero weights and zero records, and the store never writes them.
    """
    weights = np.asarray(weights)
    index = np.full(blocks * lanes, -1)
    for b in range(blocks):
        first = b * step if starts is None else starts[b]
        index[b * lanes:b * lanes + share] = np.arange(first, first + share)
    valid = (index >= 0) & (index < len(weights))
    expanded = np.zeros((blocks * lanes,) + weights.shape[1:], dtype=weights.dtype)
    expanded[valid] = weights[index[valid]]
    tensors = dict(tensors)
    for key in ("bias", "multiplier", "shift", "scale"):
        if key in tensors:
            values = np.asarray(tensors[key])
            wide = np.zeros(blocks * lanes, dtype=values.dtype)
            wide[valid] = values[np.minimum(index[valid], len(values) - 1)]
            tensors[key] = wide
    return expanded, tensors


def width_split(q_out, tiles):
    """Valid output columns of a width tile and the column step between tiles.

    The last tile ends at the layer edge, so tiles overlap when Q does not
    split evenly. The overlapped columns are written twice with equal values.
    """
    if tiles == 1:
        return q_out, 0
    valid = -(-q_out // tiles)
    step = -(-(q_out - valid) // (tiles - 1))
    if 1 <= step <= q_out - step * (tiles - 1):
        return q_out - step * (tiles - 1), step
    # the rounded-up step leaves too short a last tile, so widen the tiles until a whole step fits
    for valid in range(valid, q_out):
        step, rest = divmod(q_out - valid, tiles - 1)
        if not rest and 1 <= step <= valid:
            return valid, step
    raise MappingError(f"output width {q_out} does not split into {tiles} width tiles")


@functools.lru_cache(maxsize=1024)
def split_row_tiles(rows_total, rows_per_tile, pairs=False, unit=1):
    """Row tiles over two tile levels: tiles per block, blocks and the output-row step from block to block, or None.

    The last block starts early when the rows do not split evenly, and its
    first rows repeat rows of the block before with equal values. The step
    is a multiple of unit rows, and an even number of input rows for a load
    that counts rows in pairs.
    """
    tiles = -(-rows_total // rows_per_tile)
    best = None
    for blocks in range(max(2, -(-tiles // 256)), 257):
        for inner in range(-(-tiles // blocks), 257):
            step, rest = divmod(rows_total - inner * rows_per_tile, blocks - 1)
            if step < 1:
                break
            if not rest and step <= inner * rows_per_tile and not step % unit and not (pairs and step % 2):
                if best is None or inner * blocks < best[0] * best[1]:
                    best = (inner, blocks, step)
                break
        if best and best[0] * best[1] == tiles:
            break
    return best


def conv_levels(d, names, counts, short_rows):
    """The tile levels of a built convolution descriptor in an order whose level 3 steps in 256-byte units.

    The reduction levels stay innermost and the row tiles of a short last
    tile on level 2 or 3. Every stream's steps move with their levels.
    """
    streams = d.loads + [d.store]
    for order in itertools.permutations(names):
        reduce = [n for n in order if n in ("split", "taps") and counts[n] > 1]
        if ([order.index(n) for n in reduce] != list(range(len(reduce))) or reduce != sorted(reduce, key=names.index)
                or (short_rows and order.index("rows") < 2)):
            continue
        top = names.index(order[3])
        if counts[order[3]] > 1 and any(s.tile_stride[top] % 256 or abs(s.tile_stride[top]) >= 1 << 23
                                        for s in streams):
            continue
        for s in streams:
            s.tile_stride, s.coord1, s.coord2 = ([steps[names.index(n)] if counts[n] > 1 else 0 for n in order]
                                                 for steps in (s.tile_stride, s.coord1, s.coord2))
        return list(order)
    raise TileLevelError("the tile stride of level 3 is not a whole number of 256-byte units")


def map_conv(name, shape, mapping, tensors, dram):
    """Weight-stationary convolution: eight output channels per cluster on the lanes.

    Each PE computes a strip of output pixels of one output row. PEs 0-7 take
    output row 0 of the tile from iact plane 0 and PEs 8-15 row 1 from plane 1.
    """
    h, w, c, m_total = shape["H"], shape["W"], shape["C"], shape["M"]
    r, s = shape["R"], shape["S"]
    stride, dilation = shape.get("stride", 1), shape.get("dilation", 1)
    top, bottom, left, right = shape["pads"]
    nodes = mapping.get("nodes", 1)
    rows_per_tile = mapping.get("rows", 2)
    split = mapping.get("c_split", 1)
    chain = mapping.get("chain", 1)
    row_split = mapping.get("row_split", 1)
    p_out = (h + top + bottom - (r - 1) * dilation - 1) // stride + 1
    q_out = (w + left + right - (s - 1) * dilation - 1) // stride + 1
    if p_out < 1 or q_out < 1:
        raise MappingError("the padded input is smaller than the kernel")
    width_tiles = mapping.get("width_tiles", 1)
    q_valid, q_step = width_split(q_out, width_tiles)
    strip = mapping.get("strip") or -(-q_valid // 8)
    strips = mapping.get("strips", -(-q_valid // strip))
    strip_step = mapping.get("strip_step", strip)
    q_comp = (strips - 1) * strip_step + strip        # computed width of a tile, q_valid or more
    taps = mapping.get("tap_groups", 1)
    group_taps = -(-s // taps)                        # kernel columns of one tap group
    if not 1 <= taps <= s or (taps - 1) * group_taps >= s:
        raise MappingError(f"{s} kernel columns do not split into {taps} tap groups")
    int4 = layer_format(tensors) == "int4"
    lanes = 16 if int4 else 8                     # output channels per node

    if nodes % chain:
        raise MappingError("the node count must be a multiple of the chain length")
    groups = nodes // chain
    two_rows = False
    weights = tensors["w"]
    conv_groups = layer_groups = shape.get("groups", 1)
    group_window = None
    column_blocks = False
    if conv_groups > 1:
        if c % conv_groups or m_total % conv_groups:
            raise MappingError("the groups must divide C and M")
        group_c, group_m = c // conv_groups, m_total // conv_groups
        alone = chain == 1 and split == 1 and row_split == 1
        if taps > 1:
            weights = dense_group_weights(np.asarray(weights), conv_groups, c)
            conv_groups = 1
        elif alone and group_m % lanes == 0 and group_c % 16 == 0 and m_total == lanes * nodes:
            # Every node computes one block of a single group, so the blocks of a
            # group sit on neighbouring nodes and share that group's input slice.
            pass
        elif alone and lanes % group_m == 0 and m_total % (lanes * nodes) == 0:
            # Block b holds whole groups and reads its own window of input
            # channels from b * group_window on, with zero weights outside each group.
            group_window = lanes // group_m * group_c
        else:
            # Any other count runs as a dense convolution with zero weights outside each group.
            weights = dense_group_weights(np.asarray(weights), conv_groups, c)
            conv_groups = 1
    # A channel count below a multiple of 16 is rounded up on one node. The
    # load writes the rounded-up channels of each pixel as element pad bytes,
    # which meet zero weights.
    c_pad = -(-c // 16) * 16 if split == 1 and chain == 1 else c
    # Channel tiles round C up to whole tiles the same way. The last tile
    # reads into the next pixel, whose bytes meet zero weights.
    if split > 1 and chain == 1 and conv_groups == 1:
        c_pad = -(-c // (16 * split)) * 16 * split
    # A chain without channel tiles splits other counts into slices of
    # ceil(C / chain) channels, each rounded up to 16 in the same way.
    slice_channels = None
    if split == 1 and chain > 1 and c % (16 * chain) and conv_groups == 1:
        slice_channels = -(-c // chain)
        c_pad = -(-slice_channels // 16) * 16 * chain
    if conv_groups > 1:
        c_pad = c // conv_groups if group_window is None else -(-group_window // 16) * 16
    if c_pad % (16 * split * chain):
        raise MappingError("input channels of each node and tile must be a multiple of 16")
    ct = c_pad // (split * chain)
    if conv_groups > 1:
        ct = c_pad
    # channels of the tensor in one iact element, the rest of its ct bytes is padding
    element_channels = slice_channels or group_window or (c if split == 1 and chain == 1 and conv_groups == 1 else ct)
    if m_total <= lanes < m_total * groups and row_split == 1 and conv_groups == 1:
        # the blocks of the other nodes would hold no channel and read weights past the packed image
        raise MappingError(f"at most {lanes} output channels run on one node or a row split")
    if m_total > lanes and row_split == 1 and conv_groups > 1 and m_total % (lanes * groups):
        raise MappingError("grouped output channels must fill the lanes of every node")
    tile_blocks = nodes // row_split if row_split > 1 else groups
    m_tiles, share, share_step, tile_step = channel_tiles(m_total, lanes, tile_blocks, mapping.get("m_tiles"))
    whole_blocks = (share, share_step, tile_step) == (lanes, lanes, lanes * tile_blocks)
    if m_total > lanes and not whole_blocks:
        starts = [mt * tile_step + b * share_step for mt in range(m_tiles) for b in range(tile_blocks)]
        weights, tensors = share_blocks(weights, tensors, tile_blocks * m_tiles, lanes, share, share_step, starts)
    if int4 and strip > cn_hw.PSUM_DEPTH // 2:
        raise MappingError("INT4 strips hold at most eight psum entries")
    if row_split > 1:
        # Every node runs its own band of output rows with the same weights,
        # broadcast from node 0. A load walks one band per node, and the
        # coordinate 2 step of its level 3 moves the padding test with the band.
        # With two blocks, mesh row b takes block b, its first node multicasts
        # the weights along the row and row 0 sends its bands down the columns.
        # With two bands, mesh row r takes band r and column b block b, the
        # weights go down the columns and each band comes from a node of row 1.
        # Output channels beyond the blocks run as output-channel tiles.
        row_blocks = nodes // row_split
        two_rows = row_blocks == 2 and row_split == 4
        column_blocks = row_blocks == 4 and row_split == 2
        one_row = nodes == row_split
        if chain > 1 or split > 1 or not (two_rows or column_blocks or one_row):
            raise MappingError("a row split needs one block of output channels on every node, "
                               "two blocks on the two mesh rows or four on the four columns")
        band_nodes = list(range(nodes))
        if mapping.get("weight_mode") == "interleaved multicast":
            # Node n takes block n % 2 of band n // 2. Nodes 0 and 3 feed the
            # even and the odd nodes, whose routes share no router output.
            if not two_rows:
                raise MappingError("interleaved weights need two blocks of eight channels over four bands")
            place = Placement("row split", band_nodes, {n: n % 2 for n in band_nodes},
                              {n: 0 for n in band_nodes}, {n: n // 2 * 2 for n in band_nodes}, {},
                              list(range(0, nodes, 2)), band_nodes)
            heads = [0, 3]
            weight_place = Placement("interleaved multicast", heads, {0: 0, 3: 1}, {n: 0 for n in heads},
                                     {n: n for n in heads}, {}, [0], heads)
            weight_source = {n: heads[n % 2] for n in band_nodes}
            band_step, block_step = 2, 1
        elif column_blocks:
            # Row 0 sends the weights, so the bands come from nodes 4 and 7 and
            # no GLB serves both weights and iacts. Band 0 runs east from node
            # 4 and up the columns, band 1 west from node 7, on different router outputs.
            place = Placement("row split", band_nodes, {n: n % 4 for n in band_nodes},
                              {n: 0 for n in band_nodes}, {n: 4 if n < 4 else 7 for n in band_nodes}, {},
                              [4, 7], band_nodes)
            heads = list(range(row_blocks))
            weight_place = Placement("grouped multicast", heads, {n: n for n in heads}, {n: 0 for n in heads},
                                     {n: n for n in heads}, {}, [0], heads)
            weight_source = {n: n % 4 for n in band_nodes}
            band_step, block_step = 4, 1
        else:
            place = Placement("row split", band_nodes, {n: n // row_split for n in band_nodes},
                              {n: 0 for n in band_nodes}, {n: n % row_split for n in band_nodes}, {},
                              list(range(row_split)), band_nodes)
            heads = list(range(0, nodes, row_split))
            weight_place = Placement("grouped multicast" if two_rows else "broadcast", heads,
                                     {n: n // row_split for n in heads}, {n: 0 for n in heads},
                                     {n: n for n in heads}, {}, [0], heads)
            weight_source = {n: n // row_split * row_split for n in band_nodes}
            band_step, block_step = 1, row_split
        groups = row_blocks
    elif group_window:
        members = list(range(nodes))
        place = Placement("high bandwidth", members, {n: n for n in members}, {n: 0 for n in members},
                          {n: n for n in members}, {}, members, members)
        weight_place = place
    elif conv_groups > 1:
        place = place_grouped(nodes, conv_groups)
        weight_place = place
    else:
        place = place_conv(groups, chain, mapping.get("iact_mode"))
        weight_place = place
    weight_first, weight_inner, weight_outer = node_grid(weight_place.nodes)
    place_first, place_inner, place_outer = node_grid(place.nodes)
    slice_step = linear_nodes(place.slice_nodes, "slice")
    end_step = linear_nodes(place.ends, "chain end")
    if strips > 8 or rows_per_tile not in (1, 2) or not 1 <= strip_step <= strip or q_comp < q_valid:
        raise MappingError("output shape does not split into the PE strips")
    if row_split > 1 and (p_out % (rows_per_tile * row_split) or q_comp != q_out or width_tiles > 1):
        raise MappingError("a row split needs whole bands, whole strips and one width tile")
    pixels = (strip - 1) * stride + (group_taps - 1) * dilation + 1
    if 2 * pixels > cn_hw.IACT_DEPTH:
        raise MappingError(f"a strip needs {2 * pixels} iact entries, above the register-file depth")
    if strip > cn_hw.PSUM_DEPTH:
        raise MappingError("a strip needs more psum entries than the register file holds")
    if 16 * max(stride, dilation) > 127:
        raise MappingError("iact stride does not fit the sequencer field")

    cpairs = ct // 16
    rows_in = (rows_per_tile - 1) * stride + (r - 1) * dilation + 1
    width_in = (q_comp - 1) * stride + (group_taps - 1) * dilation + 1
    pixel_rows = ct // 16
    row_rows = width_in * pixel_rows
    # A pooled layer computes only the rows its windows read.
    p_rows = p_out
    pool = mapping.get("pool")
    if pool and row_split == 1:
        p_rows = pooled_extent(pool, p_out)
    tiles = -(-p_rows // (rows_per_tile * row_split))
    short_rows = p_rows - (tiles - 1) * rows_per_tile if p_rows % rows_per_tile else 0
    band = p_out // row_split
    if split > 256 or m_tiles > 256 or width_tiles > 256:
        raise MappingError("more than 256 tiles")
    if tiles > 256 and mapping.get("pool"):
        raise MappingError("a pooled layer takes at most 256 row tiles")

    out_rows, out_cols = p_out, q_out
    if pool:
        # The previous row tile's block is the other half of the output
        # region, so every tile must be a final one and follow its row. The
        # pass pads the columns of a short last strip and the rows of a short
        # last row tile, which it finds by the rank of the tile start.
        if row_split > 1 or width_tiles > 1:
            raise MappingError("pooling runs without a row split or width tiles, whose windows would cross "
                               "the bands or width tiles")
        out_rows, out_cols = pool["out"]
        pool_rows, pool_cross = pooled_rows(pool, rows_per_tile, tiles)
        if pool_cross and split * taps > 1:
            raise MappingError("pooling across row tiles needs one tile on level 0, so no channel tiles")
        if short_rows and split * tiles > 256:
            # the 8-bit rank of a later row tile would match the last one
            raise MappingError("a pooled short last row tile needs fewer than 257 tiles on levels 0 and 1")
        pool_left = tuple(pool.get("pads", (0, 0)))[1]
        if (out_cols - 1) * pool["stride"] - pool_left >= q_out or out_cols < 1:
            raise MappingError("pooled output width does not match the output row")

    # Two iact sources on one bank each get half its rate. Without a chain,
    # plane 1 reads a copy of the input in node 1. In a chain or a group both
    # planes read one node, so with an odd stride the input rows alternate
    # between its banks (the planes are an odd number of rows apart), and
    # with an even stride plane 1 reads a copy of its kernel rows in the
    # other bank. Load stream 2 then carries the odd rows or the copy, and
    # the parameters follow each node's weights.
    # A row split reads both planes from the node of its band, so with an odd
    # stride its rows alternate banks in the same way. Every band then starts
    # on an even row, and stream 0 writes the weights and parameters of each
    # block to every node that computes it.
    iact1_copy = chain == 1 and row_split == 1 and nodes > 1 and rows_per_tile == 2 and conv_groups == 1
    split_banks = row_split > 1 and rows_per_tile == 2 and stride % 2 == 1 and band * stride % 2 == 0 and h > 1
    own_banks = rows_per_tile == 2 and (chain > 1 or layer_groups > 1) and row_split == 1 and not iact1_copy
    own_banks = own_banks or split_banks
    row_parity = own_banks and stride % 2 == 1 and h > 1
    kernel_rows = (r - 1) * dilation + 1
    row_step = row_rows + (BANK_ROWS if row_parity else 0)    # local rows from one input row to the next
    outer_rows, outer_step = 1, 0
    if tiles > 256:
        # Row tiles go on two tile levels, and the last block of row tiles
        # starts early instead of ending in a short tile.
        # With three more tile levels in use the blocks take level 3, so their
        # step is a whole number of 256-byte units in the input and output.
        # The coordinate step of the padding test stops at 127 rows, which
        # still leaves every later block below the top edge, and the read
        # limit pads the rows past the bottom edge.
        unit = 1
        if sum(count > 1 for count in (split, taps, m_tiles, width_tiles)) == 2:
            unit = math.lcm(256 // math.gcd(256, stride * w * c), 256 // math.gcd(256, q_out * m_total))
        row_blocks = split_row_tiles(band if row_split > 1 else p_out, rows_per_tile, row_parity and stride % 2 == 1,
                                     unit)
        if row_blocks is None:
            raise TileLevelError(f"{tiles} row tiles do not split into two tile levels of at most 256")
        tiles, outer_rows, outer_step = row_blocks
        short_rows = 0
    # Resident weights keep every output-channel tile in one static region,
    # which the weight source reads at rank * (rows of one tile). The rank
    # counts levels 0 and 1 only, so the tiles go on level 1.
    resident = (mapping.get("resident_weights", False) and m_tiles > 1 and split == 1 and row_split == 1
                and taps == 1 and outer_rows == 1
                and not own_banks and width_tiles == 1 and not (pool and (pool_cross or short_rows))
                and node_grid(weight_place.nodes)[2][0] == 1)
    if mapping.get("resident_weights", False) and not resident:
        raise MappingError("resident weights need output-channel tiles without channel tiles, tap groups, "
                           "width tiles, a row split, a chain, groups, pooling across row tiles or a pooled short row tile")
    # Four tile levels in use need one besides the reductions that steps
    # every stream in whole 256-byte units on level 3. Knowing it before the
    # weights are packed saves the planner most of the time of such options.
    level_counts = {"split": split, "taps": taps, "rows": tiles, "outer_rows": outer_rows, "m": m_tiles,
                    "width": width_tiles}
    if sum(count > 1 for count in level_counts.values()) == cn_desc.TILE_LEVELS and not resident and not pool:
        node_part = r * group_taps * ct * 8 + (8 * lanes if own_banks else 0)
        level_steps = {"rows": [rows_per_tile * stride * w * c, rows_per_tile * q_out * m_total],
                       "outer_rows": [outer_step * stride * w * c, outer_step * q_out * m_total],
                       "m": [taps * split * len(weight_place.nodes) * node_part, tile_step,
                             0 if own_banks else len(place.nodes) * 8 * lanes, nodes * (group_window or 0)],
                       "width": [q_step * stride * c, q_step * m_total]}
        if not any(level_counts[n] > 1 and all(step % 256 == 0 and step < 1 << 23 for step in steps)
                   for n, steps in level_steps.items()):
            raise TileLevelError("the tile stride of level 3 is not a whole number of 256-byte units")

    # GLB
    glb = GlbAllocator()
    w_rows = r * group_taps * ct // 2
    if own_banks:
        w_base = glb.take("weights and params", w_rows + lanes // 2, split * taps > 1 or m_tiles > 1)
        p_base = w_base + w_rows
    if row_parity:
        i_base = glb.take("iacts", rows_in * row_rows, True)
        copy_base = (i_base + stride * row_step) % (2 * BANK_ROWS)
    elif own_banks:
        i_base = glb.take("iacts, plane 0", kernel_rows * row_rows, True)
        copy_base = glb.take("iacts, plane 1", kernel_rows * row_rows, True) | 1 << 11
    else:
        w_base = glb.take("weights", w_rows * (m_tiles if resident else 1),
                          (split * taps > 1 or m_tiles > 1) and not resident)
        p_base = glb.take("params", lanes // 2, m_tiles > 1)
        i_base = glb.take("iacts", rows_in * row_rows, True)
    packed_output = m_total % lanes == 0
    # One pixel per GLB row, so that a store run can start at every pixel of every node.
    out_units_per_pixel = lanes // 8 if two_rows and share == lanes else 2
    block_rows = (rows_per_tile * q_comp * out_units_per_pixel + 1) // 2
    tile_pixels = rows_per_tile * q_out
    if pool:
        tile_pixels = pool_rows * out_cols
    pool_pixels = (pool_rows + pool_cross[2]) * out_cols if pool and pool_cross else tile_pixels
    o_base = glb.take("output", block_rows + (pool_pixels if pool else 0), True)
    words = strip * rows_per_tile * strips * (2 if int4 else 1)
    if split * taps > 1:
        psum_base = glb.take("psums", words, True)
    glb_rows = max(glb.used)

    # DRAM
    x_addr = tensors["x_addr"] if "x_addr" in tensors else dram.take(h * w * c)
    w_placed = weights
    if group_window:
        w_placed = dense_group_weights(np.asarray(weights), conv_groups, c)
    if slice_channels:
        w_placed = np.zeros((len(weights), c_pad, r, s), dtype=np.asarray(weights).dtype)
        for k in range(chain):
            real = weights[:, k * slice_channels:(k + 1) * slice_channels]
            w_placed[:, k * ct:k * ct + real.shape[1]] = real
    record_bytes = 8 * lanes                      # parameter records of one node
    block_params = layer_params(tensors, lanes * groups * m_tiles)
    records = [block_params[record_bytes * b:][:record_bytes] for b in range(groups * m_tiles)]
    window_channels = None if group_window is None else m_total // lanes * group_window + ct
    tiles_split, placed_channels = split, window_channels or c_pad
    if taps > 1:
        # Tap group k packs as channel tiles k * split onwards, holding kernel
        # columns k * group_taps onwards with zero weights past S.
        w_placed = np.asarray(w_placed)
        by_taps = np.zeros((len(w_placed), taps * c_pad, r, group_taps), dtype=w_placed.dtype)
        for k in range(taps):
            columns = w_placed[:, :, :, k * group_taps:(k + 1) * group_taps]
            by_taps[:, k * c_pad:k * c_pad + columns.shape[1], :, :columns.shape[3]] = columns
        w_placed, tiles_split, placed_channels = by_taps, split * taps, taps * c_pad
    w_bytes = pack_weights_placed(w_placed, weight_place, ct, tiles_split, m_tiles, groups, placed_channels, lanes,
                                  group_window, records if own_banks else None)
    w_addr = dram.take(len(w_bytes))
    p_bytes = b"".join(records[mt * groups + place.block_of[n]] for mt in range(m_tiles) for n in sorted(place.nodes))
    p_addr = dram.take(len(p_bytes))
    y_addr = tensors["y_addr"] if "y_addr" in tensors else dram.take(out_rows * out_cols * m_total)
    regions = {"input": (x_addr, h * w * c), "weights": (w_addr, len(w_bytes)),
               "params": (p_addr, len(p_bytes)), "output": (y_addr, out_rows * out_cols * m_total)}
    images = [(w_addr, w_bytes), (p_addr, p_bytes)]
    if own_banks:
        del regions["params"]
        images.pop()
    mp = new_mapping(name, tensors, regions, images)
    mp.glb_rows = glb_rows

    d = mp.descriptor
    d.node_mask = sum(1 << n for n in place.nodes)
    # TILE LEVELS
    # A short last row tile needs its rows on level 2, the level of the
    # store's short count. Width tiles take level 0 when there are no
    # channel tiles, because level 3 steps in whole 256-byte units only.
    # A pooled layer keeps its rows on level 1, where the rank finds its last row tile.
    # Tap groups and a second level of row tiles take the places of levels
    # with one tile, and conv_levels orders the levels once the steps are known.
    level_names = ["split", "m", "rows", "width"] if (short_rows and not pool) or resident else ["split", "rows", "m", "width"]
    if width_tiles > 1 and split == 1:
        level_names = ["width"] + [n for n in level_names if n not in ("split", "width")] + ["split"]
    counts = {"split": split, "taps": taps, "rows": tiles, "outer_rows": outer_rows, "m": m_tiles,
              "width": width_tiles}
    active = [n for n in counts if counts[n] > 1 or (n == "rows" and short_rows)]
    if len(active) > cn_desc.TILE_LEVELS:
        raise TileLevelError("the tiles of the layer need more than four tile levels")
    if not set(active) <= set(level_names):
        level_names = active + [n for n in level_names if n not in active][:cn_desc.TILE_LEVELS - len(active)]
    if pool and (short_rows or pool_cross) and level_names.index("rows") != 1:
        raise TileLevelError("a pooled layer with a short last row tile or windows across row tiles keeps its "
                             "row tiles on level 1")
    level = {n: k for k, n in enumerate(level_names)}

    def per_level(**values):
        steps = [0] * 4
        for n, value in values.items():
            if n in level and (counts[n] > 1 or level[n] < 3):
                steps[level[n]] = value
        return steps

    for n in place.nodes:
        d.routes[cn_desc.PLANE_WEIGHT0][n] = weight_source[n] if row_split > 1 else n
        d.routes[cn_desc.PLANE_IACT0][n] = place.iact_source[n]
        if rows_per_tile == 2:
            d.routes[cn_desc.PLANE_IACT1][n] = 1 if iact1_copy else place.iact_source[n]
    for n, following in place.psum_next.items():
        d.routes[cn_desc.PLANE_PSUM][following] = n

    # LOAD STREAMS
    node_bytes = r * group_taps * ct * 8 + (record_bytes if own_banks else 0)
    wl = d.loads[0]
    wl.enable, wl.elem_bytes = True, 8
    wl.static = split == 1 and m_tiles == 1 and taps == 1
    wl.streaming = not wl.static
    wl.dram_base, wl.glb_base = w_addr, w_base + weight_first * NODE_ROW_STEP
    wl.count1, wl.stride1 = node_bytes // 8, 8
    wl.count2, wl.stride2, wl.glb_stride2 = weight_inner[0], node_bytes, weight_inner[1] * NODE_ROW_STEP
    wl.count3, wl.stride3 = weight_outer[0], weight_inner[0] * node_bytes
    wl.glb_stride3 = weight_outer[1] * NODE_ROW_STEP
    if split_banks:
        # The copies of a block are the innermost slices, so each element is
        # read from DRAM once and written to every node of its block.
        first, (wl.count2, block_step), (wl.count3, copy_step) = block_copies(place)
        wl.slice, wl.elem_bytes = True, 32 if node_bytes % 32 == 0 else 16
        wl.count1, wl.stride1 = node_bytes // wl.elem_bytes, wl.elem_bytes
        wl.glb_base = w_base + first * NODE_ROW_STEP
        wl.stride2, wl.glb_stride2 = node_bytes, block_step * NODE_ROW_STEP
        wl.stride3, wl.glb_stride3 = 0, copy_step * NODE_ROW_STEP
    wl.tile_stride = per_level(split=len(weight_place.nodes) * node_bytes,
                               taps=split * len(weight_place.nodes) * node_bytes,
                               m=taps * split * len(weight_place.nodes) * node_bytes)
    if resident:
        wl.static, wl.streaming = True, False
        wl.count3, wl.stride3, wl.glb_stride3 = m_tiles, len(weight_place.nodes) * node_bytes, w_rows
        wl.tile_stride = [0, 0, 0, 0]

    il = d.loads[1]
    il.enable, il.streaming, il.elem_bytes = True, True, ct
    il.elem_pad = ct - element_channels
    il.pad_value = tensors["pad_value"] & 0xFF
    il.dram_base = (x_addr - left * c - top * w * c) & cn_hw.ADDR_MASK
    il.limit = x_addr + h * w * c
    il.glb_base = i_base + place.slice_nodes[0] * NODE_ROW_STEP
    il.count1, il.stride1, il.origin1, il.extent1 = width_in, c, -left, w
    il.count2, il.stride2, il.glb_stride2 = rows_in, w * c, row_rows
    il.origin2, il.extent2 = -top, h
    il.coord1 = per_level(width=q_step * stride, taps=group_taps * dilation)
    il.coord2 = per_level(rows=rows_per_tile * stride, outer_rows=min(outer_step * stride, 127))
    il.tile_stride = per_level(split=chain * ct, taps=group_taps * dilation * c, rows=rows_per_tile * stride * w * c,
                               outer_rows=outer_step * stride * w * c, width=q_step * stride * c)
    if group_window:
        il.tile_stride[level["m"]] = nodes * group_window
    if iact1_copy:
        il.count3, il.stride3, il.glb_stride3 = 2, 0, NODE_ROW_STEP
    elif chain > 1:
        il.count3, il.stride3, il.glb_stride3 = chain, slice_channels or ct, slice_step * NODE_ROW_STEP
        il.slice = True
    elif group_window:
        il.count3, il.stride3, il.glb_stride3 = nodes, group_window, NODE_ROW_STEP
        il.slice = True
    elif conv_groups > 1:
        il.count3, il.stride3, il.glb_stride3 = conv_groups, ct, slice_step * NODE_ROW_STEP
        il.slice = True
    elif row_split > 1:
        il.count3, il.stride3, il.glb_stride3 = row_split, band * stride * w * c, slice_step * NODE_ROW_STEP
        il.coord2_stride3 = band * stride
        if band * stride > 127:
            raise MappingError("a band of a row split spans more than 127 input rows")

    if row_parity:
        # Stream 1 loads the even rows of the tile and stream 2 the odd ones.
        # The tile steps by an even number of rows, so the padding test can
        # count in row pairs.
        odd = d.loads[2] = dataclasses.replace(il, tile_stride=list(il.tile_stride))
        for parity, load in enumerate((il, odd)):
            first = parity - top
            low, high = -(first // 2), -((first - h) // 2)
            load.count2 = (rows_in - parity + 1) // 2
            load.dram_base = (il.dram_base + parity * w * c) & cn_hw.ADDR_MASK
            load.stride2, load.glb_stride2 = 2 * w * c, 2 * row_rows
            load.glb_base = il.glb_base + parity * (row_rows + BANK_ROWS)
            load.origin2, load.extent2 = -low, high - low
            load.coord2 = per_level(rows=stride, outer_rows=min(outer_step * stride // 2, 127))
            if row_split > 1:
                load.coord2_stride3 = band * stride // 2
    elif own_banks:
        # Each copy holds the kernel rows of its own output row.
        il.count2 = kernel_rows
        copy = d.loads[2] = dataclasses.replace(il, coord2=list(il.coord2), tile_stride=list(il.tile_stride))
        copy.dram_base = (il.dram_base + stride * w * c) & cn_hw.ADDR_MASK
        copy.origin2 = il.origin2 + stride
        copy.glb_base = il.glb_base - i_base + copy_base
    else:
        pl = d.loads[2]
        pl.enable, pl.static, pl.streaming, pl.elem_bytes = True, m_tiles == 1, m_tiles > 1, 8
        pl.tile_stride = per_level(m=len(place.nodes) * record_bytes)
        pl.dram_base, pl.glb_base = p_addr, p_base + place_first * NODE_ROW_STEP
        pl.count1, pl.stride1 = lanes, 8
        pl.count2, pl.stride2, pl.glb_stride2 = place_inner[0], record_bytes, place_inner[1] * NODE_ROW_STEP
        pl.count3, pl.stride3 = place_outer[0], place_inner[0] * record_bytes
        pl.glb_stride3 = place_outer[1] * NODE_ROW_STEP

    st = d.store
    st.enable, st.streaming = True, True
    st.glb_base = o_base + (block_rows if pool else 0) + place.ends[0] * NODE_ROW_STEP
    st.dram_base = y_addr
    store_blocks = groups if m_total > lanes else 1
    trimmed = row_split == 1 and (q_comp != q_out or width_tiles > 1 or short_rows
                                  or (m_total > lanes and not whole_blocks))
    if pool or (packed_output and not trimmed):
        # Walk the nodes of one pixel innermost, so the eight-byte elements fill whole DRAM beats and bursts.
        # Node-major order puts every element in its own burst, and B latency then bounds the store.
        st.elem_bytes = share
        st.count2, st.stride2, st.glb_stride2 = store_blocks, share_step, end_step * NODE_ROW_STEP
        st.count3, st.stride3, st.glb_stride3 = tile_pixels, m_total, 1
    elif not trimmed:
        st.elem_bytes = m_total
        st.count2, st.stride2, st.glb_stride2 = tile_pixels, m_total, 1
    else:
        # The store writes the valid columns of each row and, at a short last
        # row tile, only the rows inside the layer. The computed pixels past
        # the edge stay in the GLB.
        st.slice, st.elem_bytes = True, share
        st.count1, st.stride1 = q_valid, m_total
        st.count2, st.stride2, st.glb_stride2 = rows_per_tile, q_out * m_total, q_comp
        st.count3, st.stride3, st.glb_stride3 = store_blocks, share_step, end_step * NODE_ROW_STEP
        if short_rows:
            st.short_rows, st.short_level, st.short_index = short_rows, level["rows"], tiles - 1
    if row_split > 1:
        st.elem_bytes = share
        st.count2, st.stride2, st.glb_stride2 = rows_per_tile * q_out, m_total, 1
        st.count3, st.stride3, st.glb_stride3 = nodes, band * q_out * m_total, NODE_ROW_STEP
    if column_blocks:
        # Pixel by pixel with the blocks of a pixel innermost, so the four
        # nodes fill whole beats, in pairs when the blocks are 16 bytes.
        st.slice, st.elem_bytes = True, share
        st.count1, st.stride1 = rows_per_tile * q_out, m_total
        st.count2, st.stride2, st.glb_stride2 = row_split, band * q_out * m_total, band_step * NODE_ROW_STEP
        st.count3, st.stride3, st.glb_stride3 = groups, share_step, block_step * NODE_ROW_STEP
    if two_rows:
        # partial shares take one pixel per GLB row, so that each element starts a row
        st.slice, st.elem_bytes = share != lanes, share
        st.count1, st.stride1 = rows_per_tile * q_out, m_total
        st.count2, st.stride2, st.glb_stride2 = row_split, band * q_out * m_total, band_step * NODE_ROW_STEP
        st.count3, st.stride3, st.glb_stride3 = groups, share_step, block_step * NODE_ROW_STEP
    st.tile_stride = per_level(rows=tile_pixels * m_total if pool else rows_per_tile * q_out * m_total,
                               outer_rows=outer_step * q_out * m_total, m=tile_step, width=q_step * m_total)
    # The post-processor finds the row tile of a pooled layer by its rank on levels 0 and 1.
    if not resident and not pool:
        level_names = conv_levels(d, level_names, counts, short_rows)
        level = {n: k for k, n in enumerate(level_names)}
    if any(stream.tile_stride[3] % 256 for stream in d.loads + [st]):
        raise TileLevelError("the tile stride of level 3 is not a whole number of 256-byte units")
    d.tile_counts = [counts[n] for n in level_names]
    d.tile_reduce_mask = sum(1 << level[n] for n in ("split", "taps") if counts[n] > 1)
    if short_rows and st.short_rows:
        st.short_level = level["rows"]
    if pool and pool_cross:
        # the first row tile leaves out the windows above the layer
        st.dram_base = (y_addr - pool_cross[1] * out_cols * m_total) & cn_hw.ADDR_MASK

    # CLUSTER
    pe_mask = 0
    for q in range(rows_per_tile):
        for k in range(strips):
            pe = 8 * q + k
            pe_mask |= 1 << pe
            d.iact_plane[pe] = q
            d.pe_ids[pe] = PeIds(iact_row=q, iact_col=k)
    d.pe_mask = pe_mask
    d.levels = [
        SeqLevel(count=r, reduce=True),
        SeqLevel(count=cpairs, iact_release=2 * pixels, reduce=True),
        SeqLevel(count=group_taps, iact_stride=16 * dilation, reduce=True),
        SeqLevel(count=2, iact_stride=8, reduce=True),
        SeqLevel(count=8, iact_stride=1, weight_release=1, reduce=True),
        SeqLevel(count=strip, iact_stride=16 * stride, psum_stride=1),
    ]

    # NETWORK SOURCES
    ws = d.sources[cn_desc.PLANE_WEIGHT0]
    ws.enable, ws.base = True, w_base
    ws.counts = [r, cpairs, group_taps, 8]
    ws.strides = [group_taps * ct // 2, 8, ct // 2, 1]
    ws.streaming = wl.streaming
    ws.resident = resident
    for q in range(rows_per_tile):
        src = d.sources[cn_desc.PLANE_IACT0 + q]
        src.enable, src.streaming = True, True
        src.base = copy_base if own_banks and q else i_base + q * stride * row_rows
        src.tag_row = q
        src.counts = [r, cpairs, pixels, strips]
        src.strides = [dilation * row_step % (2 * BANK_ROWS), 1, pixel_rows, strip_step * stride * pixel_rows]
        src.col_steps = [0, 0, 0, 1]

    # PSUM REGION
    if split * taps > 1:
        if words > 256:
            raise MappingError("more than 256 psum words per tile")
        for nest in (d.psum_read, d.psum_write):
            nest.enable, nest.base = True, psum_base
            nest.counts = [words, 1, 1, 1]
            nest.strides = [1, 0, 0, 0]

    # POST-PROCESSOR
    ppu = d.ppu
    ppu.enable, ppu.out_streaming = True, True
    ppu.out_base = o_base * 2
    ppu.counts = [strip, rows_per_tile, strips, 1]
    ppu.out_strides = [out_units_per_pixel, q_comp * out_units_per_pixel, strip_step * out_units_per_pixel, 0]
    if int4:
        # every drain step gives accumulators 0-7 and then 8-15 of each PE, the two units of a pixel
        ppu.counts = [strip, 2, rows_per_tile, strips]
        ppu.out_strides = [out_units_per_pixel, 1, q_comp * out_units_per_pixel, strip_step * out_units_per_pixel]
        ppu.chan_steps = [0, 8, 0, 0]
    ppu.param_base, ppu.param_streaming = p_base, m_tiles > 1
    if own_banks:
        ppu.param_streaming = wl.streaming
    ppu.param_channels = lanes
    set_output_format(d, tensors)
    if pool:
        # a pixel of eight channels leaves the second unit of its GLB row empty
        sparse = out_units_per_pixel == 2 and lanes == 8
        set_pooling(d, pool, (rows_per_tile, q_comp), (pool_rows, out_cols), 1 if sparse else out_units_per_pixel,
                    sparse, pool_cross, (short_rows or rows_per_tile, q_valid))

    mp.tiles = tiles * outer_rows * split * taps * m_tiles * width_tiles
    mp.macs = p_out * q_out * m_total * c // layer_groups * r * s
    check_mapping(mp, place.nodes, mapping.get("tile_limit", 0))
    mp.fill_per_tile = r * cpairs * pixels * strips
    count_traffic(mp)
    if mp.steps_per_tile < mp.fill_per_tile:
        mp.notes.append("iact fill limits the tile")
    return mp


# CONVOLUTION, ROW STATIONARY

RS_PES = 16
RS_PIXELS = 16                    # input pixels of a strip, two iact entries each
RS_ROW_IDS = 15                   # iact row IDs 0 to 14, ID 15 matches every tag
RS_SHORT_ROWS = 7                 # largest short count of a store
RS_GROUPS = (1, 2, 4, 8)


def rs_cover(total, most):
    """Size, step and count of equal tiles that cover total, none larger than most.

    When total does not split evenly the last tile starts early and overlaps
    the one before, so the overlapped outputs are computed and stored twice.
    """
    for count in range(-(-total // most), total + 1):
        if count == 1:
            return total, 0, 1
        size = -(-total // count)
        step = -(-(total - size) // (count - 1))
        size = total - (count - 1) * step
        if 1 <= step <= size <= most:
            return size, step, count
    raise MappingError(f"{total} outputs do not split into tiles of at most {most}")


def rs_shares(m_total, width, nodes, m_tiles=None):
    """Output-channel tiles, channels per node and the channel step from one node's share to the next."""
    if nodes == 1 and m_total <= width:
        return 1, m_total, width
    shares = share_search(m_total, width, nodes, m_tiles)
    if shares is None:
        raise MappingError(f"{m_total} output channels do not split into equal shares of at most {width} "
                           f"over {nodes} nodes")
    return shares


@dataclass
class RsPlan:
    """Geometry of a row-stationary convolution (map_conv_rows)."""
    lanes: int
    nodes: int
    group: int                    # PEs of a reduction group
    pass_rows: int                # kernel rows of a pass
    passes: int
    blocks: int                   # output blocks of lanes channels per node
    rows: int                     # output rows of a band
    band_step: int
    bands: int
    short: str                    # "bands" or "strips", the loop whose last tile the store trims
    short_count: int
    strip: int
    strip_step: int
    strips: int
    split: int
    c_pad: int
    m_tiles: int
    share: int
    share_step: int
    p_out: int
    q_out: int
    span: int
    stride: int
    dilation: int
    p_cover: int = 0              # output rows and columns that the tiles compute
    q_cover: int = 0

    @property
    def ct(self):
        return self.c_pad // self.split

    @property
    def pixels(self):
        return (self.strip - 1) * self.stride + self.span

    @property
    def tiles(self):
        return self.split * self.passes * self.m_tiles * self.strips * self.bands


def rs_plan(shape, mapping, fmt):
    """Kernel-row passes, replication and folding of a row-stationary convolution, without any tensor."""
    c, m_total, r, s = shape["C"], shape["M"], shape["R"], shape["S"]
    stride, dilation = shape.get("stride", 1), shape.get("dilation", 1)
    top, bottom, left, right = shape["pads"]
    p_out = (shape["H"] + top + bottom - (r - 1) * dilation - 1) // stride + 1
    q_out = (shape["W"] + left + right - (s - 1) * dilation - 1) // stride + 1
    if p_out < 1 or q_out < 1:
        raise MappingError("the padded input is smaller than the kernel")
    if not 1 <= dilation <= 7:
        raise MappingError("the tap step of 16 * dilation bytes must fit the signed sequencer stride")
    nodes = mapping.get("nodes", 1)
    split = mapping.get("c_split", 1)
    lanes = 16 if fmt == "int4" else 8

    # PASSES AND REPLICATION
    group = mapping.get("group", 4 if r > 2 else r)
    if group not in RS_GROUPS:
        raise MappingError(f"a reduction group of {group} PEs is not a power of two up to 8")
    pass_rows = min(r, group)
    passes = -(-r // pass_rows)
    most_blocks = min(RS_PES // group, 64 // lanes)
    blocks = mapping.get("blocks", min(most_blocks, -(-m_total // (lanes * nodes))))
    if not 1 <= blocks <= most_blocks:
        raise MappingError(f"{blocks} output blocks do not fit reduction groups of {group} PEs "
                           f"and 64 parameter channels")
    m_tiles, share, share_step = rs_shares(m_total, lanes * blocks, nodes, mapping.get("m_tiles"))
    blocks = -(-share // lanes)
    row_fit = (RS_ROW_IDS - 1 - (pass_rows - 1) * dilation) // stride + 1
    if row_fit < 1:
        raise MappingError("input rows of a pass must leave iact row ID 15, which matches every tag, unused")
    rows_most = min(RS_PES // (group * blocks), row_fit, p_out, mapping.get("rows", RS_PES))
    span = (s - 1) * dilation + 1
    strip_most = min(cn_hw.PSUM_DEPTH // 2 if lanes == 16 else cn_hw.PSUM_DEPTH, (RS_PIXELS - span) // stride + 1)
    if strip_most < 1:
        raise MappingError("no strip of the output row fits the register files")
    if "strip" in mapping:
        if mapping["strip"] > strip_most:
            raise MappingError("a strip must fit the register files")
        strip_most = mapping["strip"]

    # SHORT BANDS OR STRIPS
    # The store trims one of the two at the layer's edge with its short count, and the other one covers
    # the output with equal tiles, the last overlapping the one before.
    def trimmed(most, total):
        size = most
        while total % size > RS_SHORT_ROWS and total > size:
            size -= 1
        count = -(-total // size)
        return min(size, total), size, count, total % size if count > 1 else 0

    if mapping.get("short", "bands") not in ("bands", "strips"):
        raise MappingError("the trimmed loop is the bands or the strips")
    pool = mapping.get("pool")
    p_cover, q_cover = p_out, q_out
    if pool and mapping.get("short", "bands") != "bands":
        raise MappingError("a pooled row-stationary layer trims its last band, not its last strip")
    if pool:
        # POOLED BANDS
        # The columns the windows read take one strip, because the pooling pass pads the left edge of
        # every strip. The bands step by whole rows, and the pass cuts the rows past the layer from the last.
        p_cover, q_cover = pooled_extent(pool, p_out), pooled_columns(pool, q_out)
        if q_cover > strip_most:
            raise MappingError("a pooled row-stationary layer needs the columns its windows read in one strip")
        rows_most = min(rows_most, p_cover)
        reason = None
        for rows in range(rows_most, 0, -1):
            try:
                pooled_rows(pool, rows, -(-p_cover // rows))
                break
            except MappingError as error:
                reason = reason or error
        else:
            raise reason
        bands = -(-p_cover // rows)
        band_step, short, short_count = rows, "bands", 0
        strip, strip_step, strips = q_cover, 0, 1
    choices = {} if not pool else {"bands": (strips * bands, rows, band_step, bands, strip, strip_step, strips, 0)}
    for short in ("bands", "strips"):
        if mapping.get("short", short) != short or pool:
            continue
        if short == "bands":
            rows, band_step, bands, short_count = trimmed(rows_most, p_out)
            strip, strip_step, strips = rs_cover(q_out, strip_most)
        else:
            strip, strip_step, strips, short_count = trimmed(strip_most, q_out)
            rows, band_step, bands = rs_cover(p_out, rows_most)
        choices[short] = (strips * bands, rows, band_step, bands, strip, strip_step, strips, short_count)
    short = min(choices, key=lambda k: choices[k][0])
    _, rows, band_step, bands, strip, strip_step, strips, short_count = choices[short]

    c_pad = -(-c // (16 * split)) * 16 * split
    if max(bands, strips, passes, split, m_tiles) > 256:
        raise MappingError("more than 256 tiles on a tile level")
    return RsPlan(lanes, nodes, group, pass_rows, passes, blocks, rows, band_step, bands, short, short_count,
                  strip, strip_step, strips, split, c_pad, m_tiles, share, share_step, p_out, q_out, span,
                  stride, dilation, p_cover, q_cover)


def rs_loops(plan, shape):
    """DRAM tile strides (weights, iacts, params, store), iact coordinate steps and counts of the tile loops."""
    w, c, m_total, s = shape["W"], shape["C"], shape["M"], shape["S"]
    nodes, stride, dilation = plan.nodes, plan.stride, plan.dilation
    node_bytes = plan.blocks * 8 * plan.ct * plan.pass_rows * s
    m_weight_bytes = -(-plan.passes * plan.split * nodes * node_bytes // 256) * 256
    m_param_bytes = -(-nodes * 8 * plan.lanes * plan.blocks // 256) * 256
    strides = {
        "split": (nodes * node_bytes, plan.ct, 0, 0),
        "passes": (plan.split * nodes * node_bytes, plan.pass_rows * dilation * w * c, 0, 0),
        "m": (m_weight_bytes, 0, m_param_bytes, nodes * plan.share_step),
        "strips": (0, plan.strip_step * stride * c, 0, plan.strip_step * m_total),
        "bands": (0, plan.band_step * stride * w * c, 0, plan.band_step * plan.q_out * m_total),
    }
    coords = {"split": (0, 0), "passes": (0, plan.pass_rows * dilation), "m": (0, 0),
              "strips": (plan.strip_step * stride, 0), "bands": (0, plan.band_step * stride)}
    counts = {"split": plan.split, "passes": plan.passes, "m": plan.m_tiles, "strips": plan.strips,
              "bands": plan.bands}
    return strides, coords, counts


def rs_levels(plan, strides, counts, rank):
    """Tile level of each loop: the reductions innermost, and on level 3 only a loop whose strides allow it.

    A trimmed loop takes level 2 or 3, and with rank the other loops stay off levels 0 and 1.
    """
    short = plan.short if plan.short_count else None

    def level3(n):
        return all(x % 256 == 0 for x in strides[n])

    reductions = [n for n in ("split", "passes") if counts[n] > 1 or rank]
    free = [n for n in ("m", "strips", "bands") if counts[n] > 1]
    if len(reductions) + len(free) > 4:
        raise MappingError("channel tiles, kernel-row passes, output-channel tiles, strips and bands need more "
                           "than four tile levels")
    spare = [level for level in range(len(reductions), 4)]
    for order in itertools.permutations(spare, len(free)):
        placed = dict(zip(free, order))
        if any(level == 3 and not level3(n) for n, level in placed.items()):
            continue
        if short in placed and placed[short] < 2:
            continue
        levels = dict(zip(reductions, range(len(reductions))), **placed)
        names = [None] * 4
        for n, level in levels.items():
            names[level] = n
        return names
    raise MappingError("the loop on tile level 3 needs a tile stride of whole 256-byte units")


def rs_pool_levels(counts):
    """Tile levels of a pooled row-stationary layer: a reduction on level 0, the bands on level 1.

    The post-processor finds the first and the last row tile by the rank of levels 0 and 1.
    """
    reductions = [n for n in ("split", "passes") if counts[n] > 1]
    if len(reductions) > 1:
        raise MappingError("a pooled row-stationary layer reduces over channel tiles or kernel-row passes, "
                           "not both")
    return [reductions[0] if reductions else None, "bands", "m" if counts["m"] > 1 else None, None]


def map_conv_rows(name, shape, mapping, tensors, dram):
    """Row-stationary convolution: PE pitch*q + G*b + r convolves kernel row r of the pass with input row
    q*stride + r*dilation.

    A reduction group of G PEs adds the kernel rows of output row q and
    block b in the drain. Small kernels leave room for several output blocks
    or rows (replication), and passes of G kernel rows, channel tiles,
    output-channel tiles, strips and bands fold the rest over the tile loop.
    """
    pool = mapping.get("pool")
    fmt = layer_format(tensors)
    plan = rs_plan(shape, mapping, fmt)
    h, w, c, m_total = shape["H"], shape["W"], shape["C"], shape["M"]
    r, s = shape["R"], shape["S"]
    stride, dilation = plan.stride, plan.dilation
    top, bottom, left, right = shape["pads"]
    groups = shape.get("groups", 1)
    lanes, nodes, group, blocks, rows = plan.lanes, plan.nodes, plan.group, plan.blocks, plan.rows
    pass_rows, passes, split, m_tiles = plan.pass_rows, plan.passes, plan.split, plan.m_tiles
    strip, strips, bands, p_out, q_out = plan.strip, plan.strips, plan.bands, plan.p_out, plan.q_out
    int4 = lanes == 16
    width = lanes * blocks                        # output channels of a node
    ct, c_pad = plan.ct, plan.c_pad
    cpairs = ct // 16
    pixels = plan.pixels
    rows_in = (rows - 1) * stride + (pass_rows - 1) * dilation + 1
    pixel_rows = cpairs
    row_rows = pixels * pixel_rows
    tags = blocks * pass_rows
    reduce = split > 1 or passes > 1
    reductions = split * passes
    node_bytes = width // lanes * 8 * ct * pass_rows * s
    tile_weight_rows = node_bytes // 16
    record_bytes = 8 * width
    whole = (plan.share, plan.share_step) == (width, width) and m_total == width * nodes * m_tiles
    units = width // 8                            # output units of a pixel
    by_rows = plan.short == "bands"               # output block in rows of pixels, else in columns
    pixel_units = units if whole and by_rows else 2 * -(-units // 2)
    row_units = strip * pixel_units + strip * pixel_units % 2
    words = strip * rows * blocks * (2 if int4 else 1)

    # POOLING
    # The block is read pixel by pixel, each pixel starting a GLB row, so an odd number of channel
    # groups takes twice its units (sparse).
    if pool:
        out_rows, out_cols = pool["out"]
        pool_rows, pool_cross = pooled_rows(pool, rows, bands)
        if pool_cross and reduce:
            raise MappingError("pooling across row tiles needs one tile on level 0, so no channel tiles or "
                               "kernel-row passes")
        last_rows = plan.p_cover - (bands - 1) * rows
        if last_rows < rows and reductions * bands > 256:
            raise MappingError("a pooled short last row tile needs fewer than 257 tiles on levels 0 and 1")
        pool_left = tuple(pool.get("pads", (0, 0)))[1]
        if (out_cols - 1) * pool["stride"] - pool_left >= q_out or out_cols < 1:
            raise MappingError("pooled output width does not match the output row")
        sparse = units % 2 == 1
        pixel_units = 2 * units if sparse else units
        row_units = strip * pixel_units
        pool_pixels = (pool_rows + (pool_cross[2] if pool_cross else 0)) * out_cols

    # The static load of the whole region holds back the first tile, so by default the weights stay
    # resident only when a tile that reloads them would spend at least half its MAC cycles loading.
    reload_cycles = (nodes * tile_weight_rows * 16 + rows_in * pixels * ct) // BEAT_BYTES
    exposed = 2 * reload_cycles >= cpairs * s * 16 * strip
    resident = reduce and m_tiles == 1 and mapping.get("resident_weights", exposed) and reductions <= 256
    if pool:
        # the rank of levels 0 and 1 finds the row tile
        resident = False

    # TILE LEVELS
    strides, coords, counts = rs_loops(plan, shape)

    def levels(rank):
        return rs_pool_levels(counts) if pool else rs_levels(plan, strides, counts, rank)

    # A resident weight source finds its tile's part by the rank of levels 0 and 1, so they hold the reductions.
    try:
        names = levels(resident)
    except MappingError:
        if not resident:
            raise
        resident = False
        names = levels(False)

    def per_level(stream):
        return [strides[n][stream] if n else 0 for n in names]

    def place(resident):
        glb = GlbAllocator()
        if resident:
            weights = glb.take("weights", reductions * tile_weight_rows, False)
        else:
            weights = glb.take("weights", tile_weight_rows, reduce or m_tiles > 1)
        bases = [weights, glb.take("params", record_bytes // 16, m_tiles > 1),
                 glb.take("iacts", rows_in * row_rows, True),
                 glb.take("output", (rows * row_units + (pool_pixels * pixel_units if pool else 0)) // 2, True)]
        bases.append(glb.take("psums", words, True) if reduce else None)
        return glb, bases

    if resident:
        try:
            glb, bases = place(True)
        except MappingError:
            resident = False
    if not resident:
        glb, bases = place(False)
    w_base, p_base, i_base, o_base, psum_base = bases

    # DRAM
    weights = np.asarray(tensors["w"])
    if groups > 1:
        # zero weights outside each group's input channels
        weights = dense_group_weights(weights, groups, c)
    if not whole:
        weights, tensors = share_blocks(weights, tensors, nodes * m_tiles, width, plan.share, plan.share_step)
    x_addr = tensors["x_addr"] if "x_addr" in tensors else dram.take(h * w * c)
    padded = np.zeros((m_tiles * nodes * width, c_pad, passes * pass_rows, s), dtype=np.int8)
    padded[:len(weights), :c, :r] = weights
    # entry (c, r, s) of block b holds W[width*(t*nodes+n)+lanes*b+i][c][r][s] as lane i, rows in
    # (output-channel tile, pass, channel tile, node, channel pair block, s, channel pair, b, r) order, or
    # node first with resident weights
    parts = padded.reshape(m_tiles, nodes, blocks, lanes, split, cpairs, 8, 2, passes, pass_rows, s)
    order = (0, 1, 8, 4, 5, 10, 6, 2, 9, 7, 3) if resident else (0, 8, 4, 1, 5, 10, 6, 2, 9, 7, 3)
    entries = np.ascontiguousarray(parts.transpose(order))
    # INT4 entries hold the 16 lanes two per byte
    w_bytes = (cn_model.pack_int4(entries) if int4 else entries).tobytes()
    m_weight_bytes, m_param_bytes = strides["m"][0], strides["m"][2]
    if m_tiles > 1:
        tile_bytes = len(w_bytes) // m_tiles
        w_bytes = b"".join(w_bytes[k * tile_bytes:(k + 1) * tile_bytes].ljust(m_weight_bytes, b"\0")
                           for k in range(m_tiles))
    w_addr = dram.take(len(w_bytes))
    p_bytes = layer_params(tensors, m_tiles * nodes * width)
    if m_tiles > 1:
        tile_bytes = nodes * record_bytes
        p_bytes = b"".join(p_bytes[k * tile_bytes:(k + 1) * tile_bytes].ljust(m_param_bytes, b"\0")
                           for k in range(m_tiles))
    p_addr = dram.take(len(p_bytes))
    y_bytes = (out_rows * out_cols if pool else p_out * q_out) * m_total
    y_addr = tensors["y_addr"] if "y_addr" in tensors else dram.take(y_bytes)
    mp = new_mapping(name, tensors,
                     {"input": (x_addr, h * w * c), "weights": (w_addr, len(w_bytes)),
                      "params": (p_addr, len(p_bytes)), "output": (y_addr, y_bytes)},
                     [(w_addr, w_bytes), (p_addr, p_bytes)])
    mp.glb_rows = max(glb.used)

    d = mp.descriptor
    d.node_mask = (1 << nodes) - 1
    d.tile_counts = [counts[n] if n else 1 for n in names]
    d.tile_reduce_mask = sum(1 << k for k, n in enumerate(names) if n in ("split", "passes"))
    d.group_log2 = group.bit_length() - 1
    for n in range(nodes):
        d.routes[cn_desc.PLANE_WEIGHT0][n] = n
        d.routes[cn_desc.PLANE_IACT0][n] = 0

    # LOAD STREAMS
    wl = d.loads[0]
    wl.enable, wl.dram_base, wl.glb_base = True, w_addr, w_base
    if resident:
        wl.static, wl.elem_bytes = True, node_bytes
        wl.count2, wl.stride2, wl.glb_stride2 = reductions, node_bytes, node_bytes // 16
        wl.count3, wl.stride3, wl.glb_stride3 = nodes, reductions * node_bytes, NODE_ROW_STEP
    else:
        wl.elem_bytes = node_bytes
        wl.streaming = reduce or m_tiles > 1
        wl.static = not wl.streaming
        wl.count3, wl.stride3, wl.glb_stride3 = nodes, node_bytes, NODE_ROW_STEP
        wl.tile_stride = per_level(0)

    il = d.loads[1]
    il.enable, il.streaming, il.elem_bytes = True, True, ct
    il.elem_pad = c_pad - c if split == 1 else 0
    il.pad_value = tensors["pad_value"] & 0xFF
    il.dram_base = (x_addr - left * c - top * w * c) & cn_hw.ADDR_MASK
    il.limit = x_addr + h * w * c
    il.glb_base = i_base
    il.count1, il.stride1, il.origin1, il.extent1 = pixels, c, -left, w
    il.count2, il.stride2, il.glb_stride2 = rows_in, w * c, row_rows
    il.origin2, il.extent2 = -top, h
    il.coord1 = [coords[n][0] if n else 0 for n in names]
    il.coord2 = [coords[n][1] if n else 0 for n in names]
    il.tile_stride = per_level(1)

    pl = d.loads[2]
    pl.enable, pl.elem_bytes = True, record_bytes
    pl.static, pl.streaming = m_tiles == 1, m_tiles > 1
    pl.dram_base, pl.glb_base = p_addr, p_base
    pl.count3, pl.stride3, pl.glb_stride3 = nodes, record_bytes, NODE_ROW_STEP
    pl.tile_stride = per_level(2) if m_tiles > 1 else [0] * 4

    # The store's count2 walks the loop it trims, the rows of a band or the columns of a strip.
    st = d.store
    st.enable, st.streaming = True, True
    st.glb_base, st.dram_base = o_base, y_addr
    if by_rows:
        st.count1, st.stride1 = strip, m_total
        st.count2, st.stride2, st.glb_stride2 = rows, q_out * m_total, row_units // 2
    else:
        st.count1, st.stride1 = rows, q_out * m_total
        st.count2, st.stride2, st.glb_stride2 = strip, m_total, rows * pixel_units // 2
    if whole and by_rows:
        st.elem_bytes = width
        st.count3, st.stride3, st.glb_stride3 = nodes, width, NODE_ROW_STEP
    else:
        # Every pixel of a node starts a GLB row, so that its share can start a store element.
        st.slice, st.elem_bytes = True, plan.share
        st.count3, st.stride3, st.glb_stride3 = nodes, plan.share_step, NODE_ROW_STEP
    st.tile_stride = per_level(3)
    if pool:
        # one element per pooled pixel and node, the nodes of a pixel innermost
        st.slice, st.elem_bytes = False, plan.share
        st.glb_base = o_base + rows * row_units // 2
        st.count1, st.stride1 = 1, 0
        st.count2, st.stride2, st.glb_stride2 = nodes, plan.share_step, NODE_ROW_STEP
        st.count3, st.stride3, st.glb_stride3 = pool_rows * out_cols, m_total, pixel_units // 2
        tile_steps = {"bands": pool_rows * out_cols * m_total, "m": nodes * plan.share_step}
        st.tile_stride = [tile_steps.get(n, 0) for n in names]
        if pool_cross:
            # the first row tile leaves out the windows above the layer
            st.dram_base = (y_addr - pool_cross[1] * out_cols * m_total) & cn_hw.ADDR_MASK
    elif plan.short_count:
        last = bands if plan.short == "bands" else strips
        st.short_rows, st.short_level, st.short_index = plan.short_count, names.index(plan.short), last - 1

    # CLUSTER
    pitch = group * blocks
    pe_mask = 0
    for q in range(rows):
        for b in range(blocks):
            for kernel_row in range(pass_rows):
                pe = pitch * q + group * b + kernel_row
                pe_mask |= 1 << pe
                d.pe_ids[pe] = PeIds(iact_row=q * stride + kernel_row * dilation, weight_row=kernel_row,
                                     weight_col=b)
    d.pe_mask = pe_mask
    d.levels = [
        SeqLevel(count=cpairs, iact_release=2 * pixels, reduce=True),
        SeqLevel(count=s, iact_stride=16 * dilation, reduce=True),
        SeqLevel(count=2, iact_stride=8, reduce=True),
        SeqLevel(count=8, iact_stride=1, weight_release=1, reduce=True),
        SeqLevel(count=strip, iact_stride=16 * stride, psum_stride=1),
        SeqLevel(),
    ]

    # NETWORK SOURCES
    # weight tags carry the kernel row in the row and the block in the column
    ws = d.sources[cn_desc.PLANE_WEIGHT0]
    ws.enable, ws.base = True, w_base
    ws.streaming, ws.resident = wl.streaming, resident
    ws.counts = [cpairs, s * 8, blocks, pass_rows]
    ws.strides = [s * 8 * tags, tags, pass_rows, 1]
    ws.row_steps = [0, 0, 0, 1]
    ws.col_steps = [0, 0, 1, 0]
    src = d.sources[cn_desc.PLANE_IACT0]
    src.enable, src.streaming, src.base = True, True, i_base
    src.counts = [cpairs, rows_in, pixels, 1]
    src.strides = [1, row_rows, pixel_rows, 0]
    src.row_steps = [0, 1, 0, 0]

    # PSUM REGION
    if reduce:
        for nest in (d.psum_read, d.psum_write):
            nest.enable, nest.base = True, psum_base
            nest.counts = [strip, words // strip, 1, 1]
            nest.strides = [words // strip, 1, 0, 0]

    # POST-PROCESSOR
    # A drain step gives the words of one pixel, q outer and b inner, and with INT4 weights
    # accumulators 0-7 of every group before accumulators 8-15.
    ppu = d.ppu
    ppu.enable, ppu.out_streaming, ppu.out_base = True, True, o_base * 2
    pixel_step, row_step = (pixel_units, row_units) if by_rows else (rows * pixel_units, pixel_units)
    if pool:
        pixel_step, row_step = pixel_units, strip * pixel_units
    if int4:
        ppu.counts = [strip, 2, rows, blocks]
        ppu.out_strides = [pixel_step, 1, row_step, 2]
        ppu.chan_steps = [0, 8, 0, 16]
    else:
        ppu.counts = [strip, rows, blocks, 1]
        ppu.out_strides = [pixel_step, row_step, 1, 0]
        ppu.chan_steps = [0, 0, lanes, 0]
    ppu.param_base, ppu.param_streaming, ppu.param_channels = p_base, m_tiles > 1, width
    set_output_format(d, tensors)
    if pool:
        set_pooling(d, pool, (rows, strip), (pool_rows, out_cols), units, sparse, pool_cross, (last_rows, strip))

    mp.tiles = plan.tiles
    mp.macs = p_out * q_out * m_total * c // groups * r * s
    check_mapping(mp, list(range(nodes)), mapping.get("tile_limit", 0))
    mp.fill_per_tile = cpairs * max(rows_in * pixels, s * 8 * tags)
    count_traffic(mp)
    return mp


def rs_estimate(plan, fmt):
    """MAC cycles of a row-stationary plan: the larger of its sequencer steps and network words per tile."""
    cpairs = plan.ct // 16
    s = (plan.span - 1) // plan.dilation + 1
    steps = cpairs * s * 16 * plan.strip * (2 if fmt in FP8_FORMATS else 1)
    rows_in = (plan.rows - 1) * plan.stride + (plan.pass_rows - 1) * plan.dilation + 1
    fill = cpairs * max(rows_in * plan.pixels, s * 8 * plan.blocks * plan.pass_rows)
    return plan.tiles * (max(steps, fill) + cn_hw.TILE_OVERHEAD)


def rs_options(shape, mapping, fmt):
    """Row-stationary mappings of a convolution with their estimated MAC cycles, best first."""
    fixed = {key: value for key, value in mapping.items() if key not in ("plan", "pool", "dataflow")}
    c, r, s = shape["C"], shape["R"], shape["S"]
    pool = {"pool": mapping["pool"]} if "pool" in mapping else {}
    options = []
    level_error = None
    for nodes, split, group, blocks, shorter in itertools.product(
            [fixed["nodes"]] if "nodes" in fixed else [8, 4, 2, 1],
            [fixed["c_split"]] if "c_split" in fixed else [1, 2, 4, 8, 16, 32, 64, 128],
            [fixed["group"]] if "group" in fixed else RS_GROUPS,
            [fixed["blocks"]] if "blocks" in fixed else range(1, 9), ((1, 1), (2, 1), (4, 1), (1, 2), (2, 2))):
        if split > 1 and 16 * (split - 1) >= c or group >= 2 * r:
            continue
        option = dict(fixed, nodes=nodes, c_split=split, group=group, blocks=blocks)
        try:
            plan = rs_plan(shape, dict(option, **pool), fmt)
            # shorter strips and bands, for layers whose input only fits the GLB that way
            if shorter != (1, 1):
                if plan.strip < shorter[0] or plan.rows < shorter[1] or {"strip", "rows"} & set(fixed):
                    continue
                option.update(strip=plan.strip // shorter[0], rows=plan.rows // shorter[1])
                plan = rs_plan(shape, dict(option, **pool), fmt)
        except MappingError:
            continue
        if plan.blocks != blocks:
            continue
        # GLB rows of the weights and iacts of a tile, to skip what cannot fit
        rows_in = (plan.rows - 1) * plan.stride + (plan.pass_rows - 1) * plan.dilation + 1
        weight_rows = plan.blocks * plan.ct * plan.pass_rows * s // 2
        if weight_rows + rows_in * plan.pixels * plan.ct // 16 > BANK_ROWS:
            continue
        try:
            if pool:
                rs_pool_levels(rs_loops(plan, shape)[2])
            else:
                rs_levels(plan, *rs_loops(plan, shape)[::2], False)
        except MappingError as error:
            level_error = error
            continue
        options.append((rs_estimate(plan, fmt), plan.tiles, -nodes, option))
    if not options:
        # the reason of the tile levels or of the default mapping, or else the GLB
        if level_error:
            raise level_error
        rs_plan(shape, dict(fixed, **pool), fmt)
        raise MappingError("no row-stationary option fits the register files and the GLB")
    options.sort(key=lambda item: item[:3])
    return [(item[0], item[3]) for item in options]


# FULLY CONNECTED

FC_MAX_K = 16384
FC_MAX_N = 8192
FC_MAX_BATCH = 16
FC_MAX_K_TILE = 2048              # 256 sequencer steps of eight k
FC_MAX_TILES = 256                # tile count of one tile level
# The K tiles the mapper chooses release at most 1,024 entries of a register
# file per tile. Longer tiles run (fc_k_tile_1280), and the limit is kept so
# that the measured mappings stay as they are.
FC_RELEASES = 1024


@dataclass
class FcPlan:
    """Tiling of a fully connected layer.

    Node j of N tile t holds outputs t * n_step + j * node_step onwards, share
    of them on its PE lanes and zero weights on the rest. Where N does not
    split evenly the blocks overlap, and the overlapping outputs are computed
    and stored twice with the same values. Batch tiles overlap the same way.
    """
    nodes: int
    pes: int
    lanes: int                    # outputs per PE
    share: int
    node_step: int
    n_tiles: int
    n_step: int
    k_split: int
    k_tile: int
    batch_split: int
    batch_tile: int               # batch rows stored by a tile
    batch_step: int
    cost: int = 0                 # estimated cycles

    @property
    def block(self):
        return self.pes * self.lanes

    @property
    def batch(self):
        return self.batch_tile + 1 if self.batch_tile > 1 and self.batch_tile % 2 else self.batch_tile

    @property
    def per_tile_iacts(self):
        return self.k_split > 1 or self.batch_split > 1

    def output_index(self):
        """Output of every (N tile, node, lane) as one array, -1 on a zero-weight lane."""
        lane = np.arange(self.block)
        index = (np.arange(self.n_tiles)[:, None, None] * self.n_step
                 + np.arange(self.nodes)[None, :, None] * self.node_step + lane)
        return np.where(lane < self.share, index, -1).reshape(-1)

    def k_ranges(self, k_true):
        return [range(t * self.k_tile, min((t + 1) * self.k_tile, k_true)) for t in range(self.k_split)]


def covering_tiles(total, count, most):
    """Size and step of count tiles of at most most rows that cover total rows, overlapping if they must."""
    if count == 1:
        return total, total
    if total % count == 0 and total // count <= most:
        return total // count, total // count
    for size in range(-(-total // count), most + 1):
        if (total - size) % (count - 1) == 0:
            return size, (total - size) // (count - 1)
    raise MappingError(f"a batch of {total} does not fit {count} batch tiles of at most {most}")


def output_tiles(n_out, nodes, block):
    """Fewest N tiles as (tiles, share, node step, tile step), an even split before an overlapping one."""
    for tiles in range(-(-n_out // (nodes * block)), FC_MAX_TILES + 1):
        if n_out % (tiles * nodes) == 0 and n_out // (tiles * nodes) <= block:
            share = n_out // (tiles * nodes)
            return tiles, share, share, nodes * share
        for share in range(min(block, n_out), 0, -1):
            if tiles * nodes * share < n_out:
                break
            for step in range(share, 0, -1) if nodes > 1 else [share]:
                rest = n_out - share - (nodes - 1) * step
                if rest < 0:
                    continue
                if tiles == 1:
                    if rest == 0:
                        return tiles, share, step, 0
                    continue
                tile_step, left = divmod(rest, tiles - 1)
                if left == 0 and 0 < tile_step <= (nodes - 1) * step + share:
                    return tiles, share, step, tile_step
    return None


def fc_glb(plan, int4):
    """GLB regions of one node, in allocation order."""
    glb = GlbAllocator()
    base = {"weights": glb.take("weights", plan.pes * plan.k_tile // 2, True)}
    iact_rows = plan.k_tile // 16 if plan.batch == 1 else plan.k_tile // 8 * plan.batch // 2
    base["iacts"] = glb.take("iacts", iact_rows, plan.per_tile_iacts)
    base["params"] = glb.take("params", plan.block // 2, True)
    base["output"] = glb.take("output", (plan.batch * plan.block // 8 + 1) // 2, True)
    if plan.k_split > 1:
        base["psums"] = glb.take("psums", plan.batch * plan.pes * (2 if int4 else 1), True)
    return glb, base


def fc_cost(plan, number_format):
    """Cycles of the layer, each tile taking the longer of its loads and its compute."""
    int4 = number_format == "int4"
    loaded = plan.nodes * plan.block * plan.k_tile // (2 if int4 else 1) + plan.nodes * plan.block * 8
    if plan.per_tile_iacts:
        loaded += plan.batch_tile * plan.k_tile
    steps = plan.k_tile * plan.batch * (2 if number_format in FP8_FORMATS else 1)
    compute = steps + plan.batch * plan.pes * (2 if int4 else 1) // 2 + cn_hw.TILE_OVERHEAD
    return plan.n_tiles * plan.k_split * plan.batch_split * max(loaded // BEAT_BYTES, compute)


def fc_k_splits(k_true, mapping):
    if "k_split" in mapping:
        return [mapping["k_split"]]
    return range(-(-k_true // FC_RELEASES), FC_MAX_TILES + 1)


def fc_plan(shape, mapping, number_format):
    """Nodes, PEs and N, K and batch tiles of the cheapest mapping on the most nodes; fields the mapping states are kept."""
    batch_total, k_true, n_out = shape["B"], shape["K"], shape["N"]
    if not 1 <= k_true <= FC_MAX_K:
        raise MappingError(f"K must be 1 to {FC_MAX_K}")
    if not 1 <= n_out <= FC_MAX_N:
        raise MappingError(f"N must be 1 to {FC_MAX_N}")
    if not 1 <= batch_total <= FC_MAX_BATCH:
        raise MappingError(f"batch must be 1 to {FC_MAX_BATCH}")
    int4 = number_format == "int4"
    lanes = 16 if int4 else 8
    most_batch = cn_hw.PSUM_DEPTH // 2 if int4 else cn_hw.PSUM_DEPTH
    batch_split = mapping.get("batch_split", -(-batch_total // most_batch))
    if batch_split > FC_MAX_TILES:
        raise MappingError("more than 256 tiles")
    batch_tile, batch_step = covering_tiles(batch_total, batch_split, most_batch)
    node_counts = [mapping["nodes"]] if "nodes" in mapping else range(8, 0, -1)
    pe_counts = [mapping["pes"]] if "pes" in mapping else range(4 if int4 else 8, 0, -2)

    padded_batch = batch_tile + 1 if batch_tile > 1 and batch_tile % 2 else batch_tile

    # Every node is used where N allows it. Seven nodes measured 80% of the
    # read bound on a batch-1 layer (K = 1,280, N = 1,000) where eight
    # reached 90%.
    best, reason = None, "no mapping found"
    for nodes in node_counts:
        if best is not None:
            break
        for pes in pe_counts:
            if pes > 8 or pes % 2 or pes < 2:
                raise MappingError("the PE count must be even and at most 8")
            if int4 and pes > 4:
                raise MappingError("INT4 holds at most four PEs of 16 channels per node")
            split = output_tiles(n_out, nodes, pes * lanes)
            if split is None:
                reason = f"N = {n_out} needs more than {FC_MAX_TILES} tiles or has fewer outputs than nodes"
                continue
            found = None
            for k_split in fc_k_splits(k_true, mapping):
                k_tile = -(-k_true // k_split)
                k_tile = -(-k_tile // 16) * 16
                if found and k_split > 2 * found:
                    break
                if k_split > FC_MAX_TILES:
                    reason = "more than 256 tiles"
                    break
                if (k_split - 1) * k_tile >= k_true:
                    reason = f"{k_split} K tiles leave the last one empty"
                    continue
                if k_tile > FC_MAX_K_TILE:
                    reason = f"K must be at most {FC_MAX_K_TILE} per K tile"
                    continue
                if "k_split" not in mapping and max(k_tile, k_tile // 8 * padded_batch) > FC_RELEASES:
                    reason = f"a K tile of {k_tile} releases more than {FC_RELEASES} register-file entries"
                    continue
                padded = k_split * k_tile != k_true
                if k_split > 1 and batch_tile > 1 and padded and k_tile // 8 > 127:
                    reason = "a padded K tile of more than 1,016 with batch above 1"
                    continue
                plan = FcPlan(nodes, pes, lanes, split[1], split[2], split[0], split[3], k_split, k_tile,
                              batch_split, batch_tile, batch_step)
                try:
                    fc_glb(plan, int4)
                except MappingError as error:
                    reason = str(error)
                    continue
                found = found or k_split
                plan.cost = fc_cost(plan, number_format)
                key = (plan.cost, plan.share != plan.node_step, pes)
                if best is None or key < best[0]:
                    best = (key, plan)
    if best is None:
        raise MappingError(reason)
    return best[1]


def map_fc(name, shape, mapping, tensors, dram, traffic=True):
    """Fully connected layer: one block of eight outputs per PE, weights streamed to each PE by tag.

    Iacts are broadcast to every PE. Tiles walk the output blocks, so the
    weights of one tile load while the previous tile computes. Without
    traffic the DMA bytes are not counted, which takes minutes on the
    largest layers.
    """
    batch_total, k_true, n_out = shape["B"], shape["K"], shape["N"]
    int4 = layer_format(tensors) == "int4"
    plan = fc_plan(shape, mapping, layer_format(tensors))
    nodes, pes, lanes, block = plan.nodes, plan.pes, plan.lanes, plan.block
    k_split, k_tile, tiles, batch_split = plan.k_split, plan.k_tile, plan.n_tiles, plan.batch_split
    batch_in, batch = plan.batch_tile, plan.batch
    # An odd batch tile gets one padded row and K is rounded up to 16 with
    # zero weights. Padded batch rows and K bytes come from the load's padding
    # test, except the last K element of a row when K is not a multiple of 8,
    # which reads the next bytes of the input, or padding past the read limit,
    # and meets zero weights.
    k_padded = k_split * k_tile

    # DRAM
    x_addr = tensors["x_addr"] if "x_addr" in tensors else dram.take(batch_total * k_true)
    index = plan.output_index()
    held = index >= 0
    w = np.asarray(tensors["w"])
    w_padded = np.zeros((len(index), k_padded), dtype=w.dtype)
    w_padded[held, :k_true] = w[index[held]]
    pack = pack_int4_fc_weights if int4 else pack_fc_weights
    per_tile = nodes * block
    w_bytes = b"".join(pack(w_padded[n_tile * per_tile:(n_tile + 1) * per_tile, k * k_tile:(k + 1) * k_tile],
                            1, nodes, pes)
                       for n_tile in range(tiles) for k in range(k_split))
    w_addr = dram.take(len(w_bytes))
    records = np.zeros((len(index), 8), dtype=np.uint8)
    records[held] = np.frombuffer(layer_params(tensors, n_out), dtype=np.uint8).reshape(n_out, 8)[index[held]]
    p_bytes = pack_fc_params(records.tobytes(), tiles, nodes)
    p_addr = dram.take(len(p_bytes))
    y_addr = tensors["y_addr"] if "y_addr" in tensors else dram.take(batch_total * n_out)
    mp = new_mapping(name, tensors,
                     {"input": (x_addr, batch_total * k_true), "weights": (w_addr, len(w_bytes)),
                      "params": (p_addr, len(p_bytes)), "output": (y_addr, batch_total * n_out)},
                     [(w_addr, w_bytes), (p_addr, p_bytes)])

    # GLB
    glb, base = fc_glb(plan, int4)
    block_rows = k_tile // 2
    w_base, i_base, p_base, o_base = base["weights"], base["iacts"], base["params"], base["output"]
    iact_rows = k_tile // 16 if batch == 1 else k_tile // 8 * batch // 2
    per_tile_iacts = plan.per_tile_iacts
    words = batch * pes * (2 if int4 else 1)      # drain words of a tile
    mp.glb_rows = max(glb.used)

    d = mp.descriptor
    d.node_mask = (1 << nodes) - 1
    # K tiles innermost, then N tiles and batch tiles, levels of one tile left out
    levels = [name for name, count in (("k", k_split), ("n", tiles), ("batch", batch_split)) if count > 1 or name == "n"]

    def per_level(**values):
        fields = [0, 0, 0, 0]
        for name, value in values.items():
            if name in levels:
                fields[levels.index(name)] = value
        return fields

    d.tile_counts = [count or 1 for count in per_level(k=k_split, n=tiles, batch=batch_split)]
    d.tile_reduce_mask = 1 if k_split > 1 else 0
    for n in range(nodes):
        d.routes[cn_desc.PLANE_WEIGHT0][n] = n
        d.routes[cn_desc.PLANE_WEIGHT1][n] = n
        d.routes[cn_desc.PLANE_IACT0][n] = 0

    # LOAD STREAMS
    wl = d.loads[0]
    wl.enable, wl.streaming, wl.elem_bytes = True, True, 8
    wl.dram_base, wl.glb_base = w_addr, w_base
    wl.count1, wl.stride1 = 4, 8
    wl.count2, wl.stride2, wl.glb_stride2 = nodes, 32, NODE_ROW_STEP
    wl.count3, wl.stride3, wl.glb_stride3 = pes // 2 * block_rows, nodes * 32, 2
    sub_tile = len(w_bytes) // (tiles * k_split)
    wl.tile_stride = per_level(k=sub_tile, n=k_split * sub_tile)

    il = d.loads[1]
    il.enable, il.static, il.streaming = True, not per_tile_iacts, per_tile_iacts
    il.dram_base, il.glb_base = x_addr, i_base
    il.limit = x_addr + batch_total * k_true
    il.tile_stride = per_level(k=k_tile, batch=plan.batch_step * k_true)
    if batch == 1:
        il.elem_bytes = k_tile if k_split > 1 else k_true
    else:
        il.elem_bytes = 8
        il.count1, il.stride1 = batch, k_true
        il.count2, il.stride2, il.glb_stride2 = k_tile // 8, 8, batch // 2
        if batch != batch_in:
            il.extent1 = batch_in
        if k_padded != k_true:
            il.extent2 = -(-k_true // 8)
            il.coord2 = per_level(k=k_tile // 8)

    pl = d.loads[2]
    pl.enable, pl.streaming, pl.elem_bytes = True, True, 8
    pl.dram_base, pl.glb_base = p_addr, p_base
    pl.count1, pl.stride1 = 4, 8
    pl.count2, pl.stride2, pl.glb_stride2 = nodes, 32, NODE_ROW_STEP
    pl.count3, pl.stride3, pl.glb_stride3 = block // 4, nodes * 32, 2
    pl.tile_stride = per_level(n=per_tile * 8)

    st = d.store
    st.enable, st.streaming = True, True
    st.glb_base, st.dram_base = o_base, y_addr
    st.elem_bytes = block
    st.count1, st.stride1 = batch_in, n_out
    if plan.share < block:
        # one run per batch row, so each element starts at its row
        st.elem_bytes = plan.share
        st.count1, st.count2, st.stride2, st.glb_stride2 = 1, batch_in, n_out, block // 16
    st.count3, st.stride3, st.glb_stride3 = nodes, plan.node_step, NODE_ROW_STEP
    st.tile_stride = per_level(n=plan.n_step, batch=plan.batch_step * n_out)

    # CLUSTER
    half = pes // 2
    d.pe_mask = (1 << pes) - 1
    for pe in range(pes):
        d.weight_plane[pe] = pe // half
        d.pe_ids[pe] = PeIds(weight_col=pe)
    d.levels = [
        SeqLevel(), SeqLevel(), SeqLevel(),
        SeqLevel(count=k_tile // 8, iact_release=batch, reduce=True),
        SeqLevel(count=8, iact_stride=1, weight_release=1, reduce=True),
        SeqLevel(count=batch, iact_stride=8, psum_stride=1),
    ]

    # NETWORK SOURCES
    # A PE takes block_rows weight rows, walked on two levels past 256.
    outer = next(count for count in range(1, block_rows + 1) if block_rows % count == 0 and block_rows // count <= 256)
    inner = block_rows // outer
    for plane in range(2):
        src = d.sources[plane]
        src.enable, src.streaming = True, True
        src.base = w_base + plane * half
        src.tag_col = plane * half
        src.counts = [1, outer, inner, half]
        src.strides = [0, inner * pes if outer > 1 else 0, pes, 1]
        src.col_steps = [0, 0, 0, 1]
    src = d.sources[cn_desc.PLANE_IACT0]
    src.enable, src.base, src.streaming = True, i_base, per_tile_iacts
    outer = math.gcd(iact_rows, 256)
    src.counts = [1, 1, iact_rows // outer, outer]
    src.strides = [0, 0, outer, 1]

    # PSUM REGION
    if k_split > 1:
        for nest in (d.psum_read, d.psum_write):
            nest.enable, nest.base = True, base["psums"]
            nest.counts = [words, 1, 1, 1]
            nest.strides = [1, 0, 0, 0]

    # POST-PROCESSOR
    ppu = d.ppu
    ppu.enable, ppu.out_streaming = True, True
    ppu.out_base = o_base * 2
    ppu.counts = [batch, pes, 1, 1]
    ppu.out_strides = [pes, 1, 0, 0]
    ppu.chan_steps = [0, 8, 0, 0]
    if int4:
        # each drain step gives accumulators 0-7 of every PE and then 8-15
        ppu.counts = [batch, 2, pes, 1]
        ppu.out_strides = [2 * pes, 1, 2, 0]
        ppu.chan_steps = [0, 8, 16, 0]
    ppu.param_base, ppu.param_streaming = p_base, True
    ppu.param_channels = block
    set_output_format(d, tensors)

    mp.tiles = tiles * k_split * batch_split
    mp.macs = batch_total * k_true * n_out
    mp.notes.append(f"{nodes} nodes of {pes} PEs, {tiles} N tiles of {plan.share} outputs per node"
                    f" (steps {plan.node_step} and {plan.n_step}), {k_split} K tiles of {k_tile},"
                    f" {batch_split} batch tiles of {batch_in}")
    check_mapping(mp, list(range(nodes)), mapping.get("tile_limit", 0))
    mp.fill_per_tile = half * block_rows
    if traffic:
        count_traffic(mp)
    return mp


# DEPTHWISE CONVOLUTION

SAVE_BOUND = 65536                # bytes of one output half, from the decode check of the save bound
TILE_COUNT_MAX = 256              # an 8-bit count of a tile level or a source level
COORD_STEP_MAX = 127              # signed 8-bit coordinate step of a tile level
SLICE_CHANNELS = 16


def depthwise_slices(c):
    """Slices of 16 channels, as (channel tiles, nodes, slice step, tile step) in channels.

    Node n of channel tile t computes channels t * tile step + n * slice step
    onwards. No slice runs past C, so where 16 does not divide C the slices
    overlap and the overlapping outputs are written twice with equal bytes.
    """
    if c <= SLICE_CHANNELS:
        return 1, 1, SLICE_CHANNELS, 0
    for tiles in range(-(-c // (8 * SLICE_CHANNELS)), TILE_COUNT_MAX + 1):
        options = []
        for nodes in range(2 if tiles == 1 else 1, 9):
            for step in range(SLICE_CHANNELS, 0, -1) if nodes > 1 else [SLICE_CHANNELS]:
                width = (nodes - 1) * step + SLICE_CHANNELS
                rest = c - width
                if rest < 0 or (tiles == 1 and rest) or (tiles > 1 and not rest):
                    continue
                tile_step = rest // (tiles - 1) if tiles > 1 else 0
                if tiles > 1 and (rest % (tiles - 1) or tile_step > width):
                    continue
                # full-beat stores first, then fewer nodes
                rank = (step != SLICE_CHANNELS, tile_step % SLICE_CHANNELS != 0, nodes % 2 == 1 and nodes > 1, nodes)
                options.append((rank, (tiles, nodes, step, tile_step)))
        if options:
            return min(options)[1]
    raise MappingError("the channels do not split into slices of 16 on at most 256 channel tiles")


def depthwise_cover(total, size_max, step_max):
    """Tiles of one size that cover positions 0 to total - 1, as (size, [(count, step), ...]).

    One tile level is used where it can be, else two. Tiles that do not
    divide the total overlap their neighbours by the same amount.
    """
    size_max = min(size_max, total)
    for count in range(-(-total // size_max), TILE_COUNT_MAX + 1):
        if count == 1:
            return total, []
        step = total // count
        size = total - (count - 1) * step
        if size <= size_max and step <= step_max:
            return size, [(count, step)]
        if step < 1:
            break

    # inner level without overlap, outer level overlapping
    for size in range(min(size_max, step_max), 0, -1):
        for inner in range(2, TILE_COUNT_MAX + 1):
            block = inner * size
            if block >= total:
                break
            rest = total - block
            for steps in range(-(-rest // block), TILE_COUNT_MAX):
                if rest % steps == 0 and rest // steps <= step_max:
                    return size, [(inner, size), (steps + 1, rest // steps)]
    raise MappingError(f"{total} positions do not split into tiles on two tile levels")


def depthwise_strip_max(r, s, stride):
    """The widest strip whose window fits the iact register file and the 8-bit iact stride."""
    best = 0
    for strip in range(1, cn_hw.PSUM_DEPTH + 1):
        pixels = (strip - 1) * stride + s
        if r * pixels <= cn_hw.IACT_DEPTH and 8 * pixels <= 127:
            best = strip
    return best


def depthwise_strip(q_out, mapping, strip_max=cn_hw.PSUM_DEPTH):
    """(strip, strips) of one column tile: the mapping's strip (and strips, else as many as Q needs up to
    eight), the most strips up to eight that divide Q, or the narrowest strip that holds Q in eight."""
    if "strip" in mapping:
        strip = mapping["strip"]
        strips = mapping.get("strips", min(8, -(-q_out // strip)))
        if not 1 <= strips <= 8:
            raise MappingError("a depthwise column tile holds one to eight strips")
        return strip, strips
    for strips in range(8, 0, -1):
        if q_out % strips == 0 and q_out // strips <= strip_max:
            return q_out // strips, strips
    if q_out <= 8 * strip_max:
        strip = -(-q_out // 8)
        return strip, -(-q_out // strip)
    return strip_max, 8


def depthwise_overlap(q_out, strip_max):
    """(strip, strips, strip step) of up to eight overlapping strips that end exactly at Q, the narrowest
    strip first, or None."""
    for strip in range(-(-q_out // 8), strip_max + 1):
        for strips in range(8, 1, -1):
            if (q_out - strip) % (strips - 1) == 0 and 0 < (q_out - strip) // (strips - 1) <= strip:
                return strip, strips, (q_out - strip) // (strips - 1)
    return None


def depthwise_node_bands(total, nodes, band_max, step_max):
    """(band, node step) of nodes bands of one size that cover total rows, the last ending at total, or None."""
    for band in range(-(-total // nodes), min(band_max, total) + 1):
        rest = total - band
        if rest % (nodes - 1) == 0 and 1 <= rest // (nodes - 1) <= min(band, step_max):
            return band, rest // (nodes - 1)
    return None


def depthwise_split(rows_in, widths, strips, pixels, out_rows):
    """Strips on iact plane 0, keeping the busier bank of a tile as idle as possible.

    Plane 0 reads its copy in one bank, and plane 1 its copy and the output
    writes in the other.
    """
    best = None
    for first in range(1, strips + 1):
        plane0 = rows_in * pixels * first
        plane1 = rows_in * pixels * (strips - first) + out_rows
        load = max(plane0, plane1)
        if best is None or load < best[0]:
            best = (load, first)
    return best[1]


def depthwise_levels(dims, strides):
    """Tile levels of the (count, step) dimensions, innermost first, with every stride on level 3 a multiple of
    256 bytes below 8 MiB (its signed 16-bit field). strides gives the DRAM bytes per step of each dimension
    for every stream."""
    used = [k for k, (count, _) in enumerate(dims) if count > 1]
    if len(used) > cn_desc.TILE_LEVELS:
        raise MappingError("rows, columns and channel tiles need more than four tile levels")
    if len(used) < cn_desc.TILE_LEVELS:
        return used
    for order in itertools.permutations(used):
        if all(stream[order[3]] % 256 == 0 and abs(stream[order[3]]) < 1 << 23 for stream in strides):
            return list(order)
    raise MappingError("no tile level 3 has DRAM tile strides in whole 256-byte units below 8 MiB")


def map_depthwise(name, shape, mapping, tensors, dram, traffic=True):
    """Depthwise convolution in elementwise mode, 16 channels per node and channel tile.

    PE 2k + b computes output strip k of the current output row for channel
    block b, one output row after another, so the two blocks of a pixel
    drain as a pair and the post-processor writes them in one GLB row. Each
    tile computes a band of output rows and a block of columns for the
    slices of one channel tile, and loads its input band twice, one copy per
    iact plane, in different banks. Bands, column blocks and channel tiles
    that do not divide the layer overlap their neighbours, whose outputs
    they write again with the same bytes. A layer of at most 16 channels
    gives every node its own bands instead of its own channels.
    """
    h_in, w_in, c = shape["H"], shape["W"], shape["C"]
    r, s = shape["R"], shape["S"]
    stride = shape.get("stride", 1)
    top, bottom, left, right = shape["pads"]
    p_out = (h_in + top + bottom - r) // stride + 1
    q_out = (w_in + left + right - s) // stride + 1
    pool = mapping.get("pool")

    # BOUNDS
    if not 1 <= c <= 1024:
        raise MappingError("depthwise layers take 1 to 1,024 channels")
    if not (1 <= r <= 5 and 1 <= s <= 5):
        raise MappingError("depthwise kernels are 1 to 5 rows and columns")
    if shape.get("dilation", 1) != 1:
        raise MappingError("the depthwise mapping runs without dilation")
    if stride not in (1, 2) or stride > r:
        raise MappingError("the depthwise stride must be 1 or 2 and at most R, so that every released row has arrived")
    if not (1 <= h_in <= 2048 and 1 <= w_in <= 2048):
        raise MappingError("depthwise input height and width are 1 to 2,048")
    if min(top, bottom, left, right) < 0:
        raise MappingError("a pad is negative")
    if p_out < 1 or q_out < 1:
        raise MappingError("the padded input is smaller than the kernel")

    # POOLING
    # Without a pooling pad on an axis, every band or column block pools the
    # whole windows it holds, so bands and blocks overlap in whole windows.
    # Padded rows pool across row tiles, the last of which can be short, and
    # padded columns need the output row in one column tile.
    out_rows, out_cols = pool["out"] if pool else (p_out, q_out)
    window, pool_stride, pool_top, pool_left = 1, 1, 0, 0
    if pool:
        window, pool_stride = pool["window"], pool["stride"]
        pool_top, pool_left = tuple(pool.get("pads", (0, 0)))
        if window not in (2, 3) or pool_stride not in (1, 2, 3):
            raise MappingError("the pooling fields hold windows of 2 or 3 and strides of 1 to 3")
        if out_rows < 1 or out_cols < 1 or (out_rows - 1) * pool_stride - pool_top >= p_out \
                or (out_cols - 1) * pool_stride - pool_left >= q_out:
            raise MappingError("pooled output size does not match the output plane")
    rows_windowed, cols_windowed = pool_top == 0, pool_left == 0

    def windows(extent):
        return (extent - window) // pool_stride + 1

    def span(count):
        return (count - 1) * pool_stride + window

    rows_needed = span(out_rows) if rows_windowed else p_out
    cols_needed = span(out_cols) if cols_windowed else q_out
    if rows_needed > p_out or cols_needed > q_out:
        raise MappingError("pooled output size does not match the output plane")

    # CHANNEL SLICES
    c_tiles, slice_nodes, slice_step, c_step = depthwise_slices(c)
    elem = min(c, SLICE_CHANNELS)
    fp8 = layer_format(tensors) in FP8_FORMATS

    strip_max = depthwise_strip_max(r, s, stride)
    record_rows = r * s + 8
    record_bytes = record_rows * 16

    def tiling(strip, strips, strip_step, row_nodes):
        """Columns, bands and tile levels for one strip width and node split, as a dict of the names below."""
        pixels = (strip - 1) * stride + s
        if r * pixels > cn_hw.IACT_DEPTH or 8 * pixels > 127 or r * s > cn_hw.WEIGHT_DEPTH:
            raise MappingError("the window does not fit the register files")
        if strip > cn_hw.PSUM_DEPTH:
            raise MappingError("a strip needs more psum entries than the register file holds")
        nodes = row_nodes or slice_nodes
        cols = (strips - 1) * strip_step + strip
        width_in = (cols - 1) * stride + s

        # COLUMN TILES
        # col_out is the pooled width of a block and col_stored the pooled columns it stores
        if cols_windowed:
            if windows(cols) < 1:
                raise MappingError("a column block is narrower than a pooling window")
            size, levels = depthwise_cover(out_cols, windows(cols), COORD_STEP_MAX // stride // pool_stride)
            col_size, col_levels = span(size), [(count, step * pool_stride) for count, step in levels]
            col_out, col_stored = (windows(cols), size) if rows_windowed else (out_cols, out_cols)
            if col_levels and not rows_windowed:
                raise MappingError("a pooled depthwise layer with padded rows needs its output rows in one "
                                   "column tile")
        else:
            if cols < q_out:
                raise MappingError("a pooled depthwise layer with padded columns needs its output rows in one "
                                   "column tile")
            col_size, col_levels, col_out, col_stored = q_out, [], out_cols, out_cols

        # BANDS
        def pooled_pixels(band, row_tiles):
            if not pool:
                return 0
            if rows_windowed:
                return windows(band) * col_out
            if row_tiles == 1:
                return out_rows * out_cols
            per_tile, cross = pooled_rows(pool, band, row_tiles)
            return (per_tile + cross[2]) * out_cols

        def fits(band, row_tiles):
            rows_in = (band - 1) * stride + r
            first = depthwise_split(rows_in, width_in, strips, pixels, band * cols)
            width1 = width_in - first * strip_step * stride
            pooled = pooled_pixels(band, row_tiles)
            store_bytes = elem * nodes * (pooled if pool else band * col_size)
            glb_rows = (rows_in * width_in + (rows_in * width1 if first < strips else 0) + band * cols + pooled
                        + record_rows)
            return store_bytes <= SAVE_BOUND and glb_rows <= BANK_ROWS and rows_in <= TILE_COUNT_MAX

        band_cap = min(rows_needed, TILE_COUNT_MAX, mapping.get("band", rows_needed))
        if mapping.get("tile_limit"):
            # the tile estimate of check_mapping: MAC steps, drain words of every PE, fixed overhead
            row_cycles = r * s * strip * (2 if fp8 else 1) + strip * strips
            band_cap = min(band_cap, max(1, (mapping["tile_limit"] - cn_hw.TILE_OVERHEAD) // row_cycles))
        node_step, cross = 0, None
        if not rows_windowed:
            for band in range(band_cap, 0, -1):
                row_tiles, cross = -(-p_out // band), None
                if row_tiles > 1 and (band % pool_stride or row_tiles > TILE_COUNT_MAX
                                      or band * stride > COORD_STEP_MAX):
                    continue
                try:
                    if row_tiles > 1:
                        cross = pooled_rows(pool, band, row_tiles)[1]
                except MappingError:
                    continue
                if fits(band, row_tiles):
                    break
            else:
                raise MappingError("no row tile of whole pooling strides fits the save bound and the GLB")
            row_levels = [(row_tiles, band)] if row_tiles > 1 else []
        else:
            # in pooled rows, which are the output rows without pooling
            step_max = COORD_STEP_MAX // stride // pool_stride
            band_windows = windows(band_cap)
            while band_windows > 0:
                if fits(span(band_windows), 1):
                    if not row_nodes:
                        size, levels = depthwise_cover(out_rows, band_windows, step_max)
                        break
                    size, levels = depthwise_cover(out_rows, row_nodes * band_windows, step_max)
                    split = depthwise_node_bands(size, row_nodes, band_windows, step_max)
                    if split:
                        size, node_step = split
                        break
                    if size < row_nodes:
                        raise MappingError("fewer rows than nodes")
                band_windows -= 1
            if band_windows < 1:
                raise MappingError("no band of output rows fits the save bound and the GLB")
            band, node_step = span(size), node_step * pool_stride
            row_levels = [(count, step * pool_stride) for count, step in levels]
        rows_in = (band - 1) * stride + r
        first = depthwise_split(rows_in, width_in, strips, pixels, band * cols)
        column = first * strip_step * stride
        pooled = pooled_pixels(band, row_levels[0][0] if row_levels else 1)

        # TILE LEVELS
        # Pooling across row tiles finds the row tile on level 1 with one tile on level 0.
        out_width = out_cols if pool else q_out
        steps = {"row": (stride * w_in * c, out_width * c), "col": (stride * c, c), "chan": (1, 1), "none": (0, 0)}
        dims = row_levels + col_levels + [(c_tiles, c_step)]
        kinds = ["row"] * len(row_levels) + ["col"] * len(col_levels) + ["chan"]
        if cross:
            dims, kinds = [(1, 0)] + dims, ["none"] + kinds
        input_steps = [step * steps[k][0] for k, (_, step) in zip(kinds, dims)]
        output_steps = [step * steps[k][1] // (pool_stride if k in ("row", "col") else 1)
                        for k, (_, step) in zip(kinds, dims)]
        weight_steps = [(0 if row_nodes else nodes * record_bytes) if k == "chan" else 0 for k in kinds]
        if cross:
            order = [k for k, (count, _) in enumerate(dims) if count > 1 or k == 0]
        else:
            order = depthwise_levels(dims, [input_steps, output_steps, weight_steps])
        return dict(strip=strip, strips=strips, strip_step=strip_step, pixels=pixels, cols=cols,
                    col_size=col_size, col_out=col_out, col_stored=col_stored, width_in=width_in, nodes=nodes, node_step=node_step, band=band,
                    rows_in=rows_in, first=first, column=column, width1=width_in - column, pooled=pooled,
                    cross=cross, dims=dims, kinds=kinds, order=order,
                    input_steps=input_steps, output_steps=output_steps, weight_steps=weight_steps)

    # STRIP WIDTHS AND NODE SPLITS
    # Narrower strips leave room for taller bands, where the rows would need too many tile levels. Row
    # splits over the nodes come first for a layer of one slice.
    strip, strips = depthwise_strip(cols_needed, mapping, strip_max)
    widths = [(strip, strips, strip)]
    if "strip" not in mapping:
        if not cols_windowed and strip * strips != q_out:
            overlap = depthwise_overlap(q_out, strip_max)
            widths = [overlap] + widths if overlap else widths
        widths += [(narrow, 8, narrow) for narrow in range(min(strip, strip_max) - 1, 0, -1)]
    splits = [0]
    if c <= SLICE_CHANNELS and rows_windowed and mapping.get("row_split", True):
        splits = list(range(min(8, out_rows), 1, -1)) + splits
    refusals = []
    for row_nodes, (strip, strips, strip_step) in itertools.product(splits, widths):
        try:
            plan = tiling(strip, strips, strip_step, row_nodes)
            break
        except MappingError as error:
            if str(error) not in refusals:
                refusals.append(str(error))
    else:
        raise MappingError("; ".join(refusals))
    strip, strips, strip_step, pixels = plan["strip"], plan["strips"], plan["strip_step"], plan["pixels"]
    cols, col_size, nodes, node_step = plan["cols"], plan["col_size"], plan["nodes"], plan["node_step"]
    col_out, col_stored = plan["col_out"], plan["col_stored"]
    band, rows_in, first, column = plan["band"], plan["rows_in"], plan["first"], plan["column"]
    width_in, width1, pooled, cross = plan["width_in"], plan["width1"], plan["pooled"], plan["cross"]
    dims, kinds, order = plan["dims"], plan["kinds"], plan["order"]
    input_steps, output_steps, weight_steps = plan["input_steps"], plan["output_steps"], plan["weight_steps"]
    row_split = node_step > 0
    tile_counts = [1] * cn_desc.TILE_LEVELS
    for level, k in enumerate(order):
        tile_counts[level] = dims[k][0]
    tiles = int(np.prod(tile_counts))

    # DRAM
    x_addr = tensors["x_addr"] if "x_addr" in tensors else dram.take(h_in * w_in * c)
    params = layer_params(tensors, c + SLICE_CHANNELS)
    taps = tensors["w"].reshape(c, r * s).T
    records = bytearray()
    for t in range(c_tiles):
        for n in range(1 if row_split else nodes):
            low = t * c_step + n * slice_step
            node_taps = np.zeros((r * s, SLICE_CHANNELS), dtype=taps.dtype)
            node_taps[:, :min(c - low, SLICE_CHANNELS)] = taps[:, low:low + SLICE_CHANNELS]
            if layer_format(tensors) == "int4":
                node_taps = int4_depthwise_entries(node_taps)
            records += node_taps.tobytes()
            records += params[8 * low:8 * low + 8 * SLICE_CHANNELS]
    w_addr = dram.take(len(records))
    y_addr = tensors["y_addr"] if "y_addr" in tensors else dram.take(out_rows * out_cols * c)
    mp = new_mapping(name, tensors,
                     {"input": (x_addr, h_in * w_in * c), "weights": (w_addr, len(records)),
                      "output": (y_addr, out_rows * out_cols * c)},
                     [(w_addr, bytes(records))])

    # GLB
    serial = mapping.get("serial_loads", False)
    records_static = c_tiles == 1 and not serial
    records_streaming = not records_static and not serial
    glb = GlbAllocator()
    copy_base = [glb.take("input, plane 0", rows_in * width_in, True)]
    if first < strips:
        copy_base.append(glb.take("input, plane 1", rows_in * width1, True) | 1 << 11)
    wp_base = glb.take("weights and params", record_rows, records_streaming)
    o_base = glb.take("output", band * cols + pooled, True) | 1 << 11
    mp.glb_rows = max(glb.used)

    d = mp.descriptor
    d.node_mask = (1 << nodes) - 1
    d.elementwise = True
    d.tile_counts = tile_counts
    for n in range(nodes):
        d.routes[cn_desc.PLANE_WEIGHT0][n] = n
        for plane in range(len(copy_base)):
            d.routes[cn_desc.PLANE_IACT0 + plane][n] = n

    # LOAD STREAMS
    # One channel tile keeps the records static. With several, every tile loads those of its channel tile. A
    # single copy of them holds back the load of the next tile until the compute tile ends.
    wl = d.loads[0]
    wl.enable, wl.elem_bytes = True, record_bytes
    wl.static, wl.streaming = records_static, records_streaming
    wl.dram_base, wl.glb_base = w_addr, wp_base
    wl.count3, wl.stride3, wl.glb_stride3 = nodes, 0 if row_split else record_bytes, NODE_ROW_STEP
    for plane, base in enumerate(copy_base):
        offset = column if plane else 0
        il = d.loads[1 + plane]
        il.enable, il.streaming, il.elem_bytes = True, True, 16
        il.pad_value = tensors["pad_value"] & 0xFF
        il.dram_base = (x_addr + (offset - left) * c - top * w_in * c) & cn_hw.ADDR_MASK
        il.limit = x_addr + h_in * w_in * c
        il.glb_base = base
        il.count1, il.stride1 = width1 if plane else width_in, c
        il.origin1, il.extent1 = offset - left, w_in
        il.count2, il.stride2, il.glb_stride2 = rows_in, w_in * c, width1 if plane else width_in
        il.origin2, il.extent2 = -top, h_in
        if row_split:
            # every node loads its own band, which meets the top and bottom pads at its own rows
            il.count3, il.stride3, il.glb_stride3 = nodes, node_step * stride * w_in * c, NODE_ROW_STEP
            il.coord2_stride3 = node_step * stride
        else:
            il.count3, il.stride3, il.glb_stride3 = nodes, slice_step, NODE_ROW_STEP
            il.slice = nodes > 1

    st = d.store
    st.enable, st.streaming, st.elem_bytes = True, True, elem
    st.slice = nodes > 1 or elem < SLICE_CHANNELS
    st.dram_base = y_addr
    node_bytes = node_step // pool_stride * (out_cols if pool else q_out) * c if row_split else slice_step
    st.count3, st.stride3, st.glb_stride3 = nodes, node_bytes, NODE_ROW_STEP
    st.glb_base = o_base + (band * cols if pool else 0)
    if cross:
        # Level 3 walks the pooled pixels, which the first and last row tiles trim, and the first row tile
        # leaves out the windows above the layer.
        per_tile = band // pool_stride
        st.slice = False
        st.count2, st.stride2, st.glb_stride2 = nodes, slice_step, NODE_ROW_STEP
        st.count3, st.stride3, st.glb_stride3 = per_tile * out_cols, c, 1
        st.dram_base = (y_addr - cross[1] * out_cols * c) & cn_hw.ADDR_MASK
    elif pool and not rows_windowed:
        st.count1, st.stride1 = out_rows * out_cols, c
    elif pool:
        st.count1, st.stride1 = col_stored, c
        st.count2, st.stride2, st.glb_stride2 = windows(band), out_cols * c, col_out
    elif col_size == cols == q_out and row_split:
        # Pixel by pixel within each node's band, where the slice walk would put the nodes innermost and
        # send every pixel of fewer than 16 bytes to another band.
        st.slice = False
        st.count2, st.stride2, st.glb_stride2 = band * q_out, c, 1
    elif col_size == cols == q_out:
        st.count1, st.stride1 = band * q_out, c
    else:
        st.count1, st.stride1 = col_size, c
        st.count2, st.stride2, st.glb_stride2 = band, q_out * c, cols

    for level, k in enumerate(order):
        step = dims[k][1]
        for il in d.loads[1:1 + len(copy_base)]:
            il.tile_stride[level] = input_steps[k]
            if kinds[k] == "row":
                il.coord2[level] = step * stride
            elif kinds[k] == "col":
                il.coord1[level] = step * stride
        wl.tile_stride[level] = weight_steps[k]
        st.tile_stride[level] = output_steps[k]

    # CLUSTER
    pe_mask = 0
    for k in range(strips):
        for channel_block in range(2):
            pe = 2 * k + channel_block
            pe_mask |= 1 << pe
            d.iact_plane[pe] = 0 if k < first else 1
            d.pe_ids[pe] = PeIds(iact_row=channel_block, iact_col=k, weight_row=channel_block)
    d.pe_mask = pe_mask
    d.levels = [
        SeqLevel(count=band, iact_release=stride * pixels),
        SeqLevel(count=r, iact_stride=8 * pixels, weight_stride=s, reduce=True),
        SeqLevel(count=s, iact_stride=8, weight_stride=1, reduce=True),
        SeqLevel(count=strip, iact_stride=8 * stride, psum_stride=1),
        SeqLevel(), SeqLevel(),
    ]

    # NETWORK SOURCES
    ws = d.sources[cn_desc.PLANE_WEIGHT0]
    ws.enable, ws.streaming, ws.base, ws.entry1_row = True, records_streaming, wp_base, 1
    ws.counts = [r * s, 1, 1, 1]
    ws.strides = [1, 0, 0, 0]
    plane_strips = [(0, first), (first, strips)]
    for plane, base in enumerate(copy_base):
        low, high = plane_strips[plane]
        src = d.sources[cn_desc.PLANE_IACT0 + plane]
        src.enable, src.streaming, src.entry1_row = True, True, 1
        src.base, src.tag_col = base, low
        src.counts = [rows_in, pixels, high - low, 1]
        src.strides = [width1 if plane else width_in, 1, strip_step * stride, 0]
        src.col_steps = [0, 0, 1, 0]

    # POST-PROCESSOR
    ppu = d.ppu
    ppu.enable, ppu.out_streaming, ppu.out_base = True, True, o_base * 2
    ppu.counts = [band, strip, strips, 2]
    ppu.out_strides = [2 * cols, 2, 2 * strip_step, 1]
    ppu.chan_steps = [0, 0, 0, 8]
    ppu.param_base, ppu.param_channels = wp_base + r * s, 16
    ppu.param_streaming = records_streaming
    set_output_format(d, tensors)
    if pool and rows_windowed:
        set_pooling(d, pool, (band, cols), (windows(band), col_out), 2)
    elif cross:
        # the last row tile ends at P and the block at Q, the rest is pooling pad
        last_rows = p_out - (dims[1][0] - 1) * band
        set_pooling(d, pool, (band, cols), (band // pool_stride, out_cols), 2, rows=cross,
                    valid=(last_rows, min(cols, q_out)))
    elif pool:
        set_pooling(d, pool, (p_out, cols), (out_rows, out_cols), 2, valid=(p_out, min(cols, q_out)))

    mp.tiles = tiles
    mp.macs = p_out * q_out * c * r * s
    try:
        d.pack()
    except ValueError as error:
        raise MappingError(f"a descriptor field is out of range: {error}")
    check_mapping(mp, list(range(nodes)), mapping.get("tile_limit", 0))
    mp.fill_per_tile = rows_in * pixels * max(first, strips - first)
    if st.elem_bytes * st.count1 * st.count2 * st.count3 > SAVE_BOUND:
        raise MappingError("a tile stores more than the save bound")
    if traffic:
        count_traffic(mp)
    return mp


# FP8 REDUCTION ORDER

def chain_slices(placement):
    """Input slices of one psum chain from its first cluster to its last."""
    orders = []
    for head in set(placement.psum_next) - set(placement.psum_next.values()):
        order = [head]
        while order[-1] in placement.psum_next:
            order.append(placement.psum_next[order[-1]])
        orders.append([placement.slice_of[n] for n in order])
    # Two slices add alike in either order, so only longer chains must agree.
    if len(orders[0]) > 2 and any(order != orders[0] for order in orders):
        raise MappingError("the chains add their slices in different orders")
    return orders[0]


def rs_chosen(layer):
    """The options the planner takes for a row-stationary layer, found on zero tensors at the same sizes."""
    shape, fmt = layer["shape"], layer["format"]
    m, c = shape["M"], shape["C"] // shape.get("groups", 1)
    tensors = {"format": fmt, "w": np.zeros((m, c, shape["R"], shape["S"]), np.int8), "bias": np.zeros(m),
               "scale": np.ones(m), "clamp": [0, 0], "pad_value": 0, "x_addr": 1 << 32, "y_addr": 1 << 36}
    mapping = dict(layer["mapping"], pool=layer["pool"]) if "pool" in layer else layer["mapping"]
    return plan_conv(layer.get("name", "layer"), shape, mapping, tensors, DramAllocator(1 << 40)).chosen


def reduction_plan(layer):
    """How the mapping splits each FP8 sum over tiles, chain clusters and drain-group PEs (cn_model.planned_sum).

    None means one PE adds every term.
    """
    shape, mapping = layer["shape"], layer["mapping"]
    if layer.get("format", "int8") not in FP8_FORMATS:
        return None
    if layer["kind"] == "fc":
        return [[[k]] for k in fc_plan(shape, mapping, layer["format"]).k_ranges(shape["K"])]
    if layer["kind"] != "conv":
        return None
    c, r, m = shape["C"], shape["R"], shape["M"]
    split = mapping.get("c_split", 1)
    if mapping.get("dataflow") == "row stationary":
        # passes of kernel rows outside channel tiles, and the rows past R of the last pass give -0
        if mapping.get("plan") == "auto":
            mapping = rs_chosen(layer)
        plan = rs_plan(shape, mapping, layer["format"])
        return [[[(range(t * plan.ct, (t + 1) * plan.ct), range(row, row + 1))
                  for row in range(k * plan.pass_rows, (k + 1) * plan.pass_rows)]]
                for k in range(plan.passes) for t in range(plan.split)]
    taps = mapping.get("tap_groups", 1)
    if taps > 1:
        # tap group k adds kernel columns k * ceil(S / taps) onwards, one reduction level outside the channel tiles
        width = -(-shape["S"] // taps)
        plain = dict(layer, shape=dict(shape, groups=1), mapping=dict(mapping, tap_groups=1))
        tiles = reduction_plan(plain) or [[[(range(c), range(r))]]]
        return [[[pe + (range(k * width, min((k + 1) * width, shape["S"])),) for pe in cluster] for cluster in tile]
                for k in range(taps) for tile in tiles]
    chain = mapping.get("chain", 1)
    groups = shape.get("groups", 1)
    lanes = 16 if layer.get("format") == "int4" else 8
    nodes = mapping.get("nodes", 1)
    if groups > 1 and chain == 1 and split == 1 and mapping.get("row_split", 1) == 1:
        # the grouped forms of map_conv, and the dense form below
        group_c, group_m = c // groups, m // groups
        if group_m % lanes == 0 and group_c % 16 == 0 and m == lanes * nodes:
            return None
        if lanes % group_m == 0 and m % (lanes * nodes) == 0:
            # block b reads its own window of channels, and its channel blocks start at the window
            per_block = lanes // group_m
            window = per_block * group_c
            return {"groups": [[[[(range(g // per_block * window, (g // per_block + 1) * window), range(r))]]]
                               for g in range(groups)]}
    order = [0]
    if chain > 1:
        order = chain_slices(place_conv(nodes // chain, chain, mapping.get("iact_mode")))
    if split == 1 and chain > 1 and c % (16 * chain):
        # slices of ceil(C / chain) channels, each loaded from its own first channel
        width = -(-c // chain)
        return [[[(range(min(k * width, c), min((k + 1) * width, c)), range(r))] for k in order]]
    ct = -(-c // 16) * 16 if split == 1 and chain == 1 else c // (split * chain)
    if split > 1 and chain == 1:
        # channel tiles of a multiple of 16, the last one past C
        ct = -(-c // (16 * split)) * 16
    return [[[(range(min((t * chain + k) * ct, c), min((t * chain + k + 1) * ct, c)), range(r))] for k in order]
            for t in range(split)]


# MAPPING CHOICE

def conv_options(shape, mapping, fmt):
    """Weight-stationary mappings of a convolution with their estimated utilization, best first."""
    c, m_total = shape["C"], shape["M"]
    r, s = shape["R"], shape["S"]
    stride, dilation = shape.get("stride", 1), shape.get("dilation", 1)
    top, bottom, left, right = shape["pads"]
    p_out = (shape["H"] + top + bottom - (r - 1) * dilation - 1) // stride + 1
    q_out = (shape["W"] + left + right - (s - 1) * dilation - 1) // stride + 1
    if p_out < 1 or q_out < 1:
        raise MappingError("the padded input is smaller than the kernel")
    lanes = 16 if fmt == "int4" else 8
    pooled = "pool" in mapping

    # Kernel columns whose pixels overflow the iact register file run as tap
    # groups, a reduction level of their own.
    taps = mapping.get("tap_groups") or next(
        (k for k in range(1, s + 1) if (-(-s // k) - 1) * dilation + 1 <= cn_hw.IACT_DEPTH // 2), s)
    group_taps = -(-s // taps)
    longest = min(cn_hw.PSUM_DEPTH // 2 if fmt == "int4" else cn_hw.PSUM_DEPTH,
                  (cn_hw.IACT_DEPTH // 2 - (group_taps - 1) * dilation - 1) // stride + 1)
    if longest < 1:
        raise MappingError(f"{group_taps} taps at dilation {dilation} span more input pixels than the iact "
                           f"register file holds")
    options = []
    too_many_levels = False
    fixed = {key: value for key, value in mapping.items() if key not in ("plan", "pool")}
    least_width = -(-q_out // (8 * longest))
    widths = sorted({min(count, q_out, 256) for count in list(range(least_width, least_width * 8 + 1))
                     + [least_width << k for k in range(4, 9)]})
    for nodes, row_split, rows, split, width_tiles in itertools.product(
            [8, 4, 2, 1], [1, 2, 4, 8], [2, 1], [1, 2, 4, 8, 16, 32, 64, 128], widths):
        if row_split > nodes or (row_split > 1 and (width_tiles > 1 or p_out % (rows * row_split))):
            continue
        if row_split > 1 and (split > 1 or (nodes != row_split and not (nodes == 8 and row_split in (2, 4)))):
            continue
        if pooled and (row_split > 1 or width_tiles > 1 or not pool_fits(mapping["pool"], p_out, rows)):
            continue
        if m_total <= lanes and row_split < nodes:
            continue
        try:
            q_valid, _ = width_split(q_out, width_tiles)
            m_tiles = channel_tiles(m_total, lanes, nodes // row_split)[0]
        except MappingError:
            continue
        row_tiles = -(-p_out // (rows * row_split))
        outer_rows = 1
        if row_tiles > 256:
            if pooled:
                continue
            row_blocks = split_row_tiles(p_out // row_split, rows)
            if row_blocks is None:
                continue
            row_tiles, outer_rows, _ = row_blocks
        short = row_split == 1 and p_out % rows
        levels = sum(count > 1 for count in (split, taps, row_tiles, outer_rows, m_tiles, width_tiles))
        if levels + (short and row_tiles == 1) > cn_desc.TILE_LEVELS:
            too_many_levels = True
            continue
        for strip in sorted({-(-q_valid // n) for n in range(1, 9)}):
            if strip > longest:
                continue
            strips = -(-q_valid // strip)
            steps = [strip]
            if row_split > 1 and strips * strip != q_out:
                continue
            # GLB rows of the weights, the iact rows, the output block and the psums of a tile, to skip what
            # cannot fit
            ct = -(-c // 16) * 16 // split
            width_in = ((strips - 1) * steps[0] + strip - 1) * stride + (group_taps - 1) * dilation + 1
            rows_in = (rows - 1) * stride + (r - 1) * dilation + 1
            words = strip * rows * strips * (2 if fmt == "int4" else 1) if split * taps > 1 else 0
            if r * group_taps * ct // 2 + rows_in * width_in * ct // 16 + rows * strips * strip + words > BANK_ROWS:
                continue
            for strip_step in steps:
                option = dict(nodes=nodes, rows=rows, strip=strip)
                if strip_step != strip:
                    option["strip_step"] = strip_step
                for key, value in (("row_split", row_split), ("c_split", split), ("width_tiles", width_tiles),
                                   ("tap_groups", taps)):
                    if value > 1:
                        option[key] = value
                if any(option.get(key, 1) != value for key, value in fixed.items()
                       if key in ("nodes", "rows", "strip", "row_split", "c_split", "width_tiles")):
                    continue
                option.update({key: value for key, value in fixed.items() if key not in option})
                tiles = row_tiles * outer_rows * m_tiles * split * taps * width_tiles
                c_pad = -(-c // 16) * 16
                cycles = tiles * r * group_taps * c_pad // split * strip
                estimate = p_out * q_out * m_total * c // shape.get("groups", 1) * r * s / (cycles * 128 * lanes)
                options.append((estimate, tiles, -nodes, option))
    if not options and too_many_levels and not pooled:
        raise TileLevelError("the tiles of the layer need more than four tile levels")
    options.sort(key=lambda item: (-item[0], item[1], item[2]))
    return [(item[0], item[3]) for item in options]


def plan_conv(name, shape, mapping, tensors, dram, attempts=48, tries=2000):
    """The first of the best estimated mappings that the mapper accepts.

    Every option is mapped in full, so the register-file, GLB, multicast and
    flow checks decide. An option refused for its GLB budget or its tile
    levels is refused before the costly checks, so it does not count as one
    of the attempts. The reasons of the refused options are kept for the
    error when none maps.
    """
    if mapping.get("dataflow") == "row stationary":
        reasons = {}
        for _, option in rs_options(shape, mapping, layer_format(tensors))[:attempts]:
            try:
                mp = map_conv_rows(name, shape, dict(option, pool=mapping["pool"]) if "pool" in mapping else option,
                                   tensors, dram)
                mp.chosen = option
                return mp
            except MappingError as error:
                reasons[str(error)] = reasons.get(str(error), 0) + 1
        raise MappingError("no row-stationary mapping: " + "; ".join(f"{k} ({n})" for k, n in reasons.items()))
    reasons = {}
    options = conv_options(shape, mapping, layer_format(tensors))
    if not options and "pool" in mapping:
        # no option keeps the pooling windows inside the valid pixels, so let the mapper name the reason
        options = conv_options(shape, {key: value for key, value in mapping.items() if key != "pool"},
                               layer_format(tensors))
    for _, option in options[:tries]:
        if attempts == 0:
            break
        # resident weights first, which save the weight load of every output-channel tile
        for choice in ({"resident_weights": True}, {}):
            if "resident_weights" in mapping and choice:
                continue
            chosen = dict(option, **choice)
            try:
                mp = map_conv(name, shape, dict(chosen, pool=mapping["pool"]) if "pool" in mapping else chosen,
                              tensors, dram)
                mp.chosen = chosen
                return mp
            except MappingError as error:
                if not choice:
                    reasons[str(error)] = reasons.get(str(error), 0) + 1
                    attempts -= not isinstance(error, (GlbBudgetError, TileLevelError))
    if not reasons:
        raise MappingError("no weight-stationary option fits the register files and the GLB")
    raise MappingError("no weight-stationary mapping: " + "; ".join(f"{k} ({n})" for k, n in reasons.items()))


def map_layer(name, layer, tensors, dram):
    mapping = dict(layer["mapping"], pool=layer["pool"]) if "pool" in layer else layer["mapping"]
    if layer["kind"] == "conv" and mapping.get("plan") == "auto":
        return plan_conv(name, layer["shape"], mapping, tensors, dram)
    if layer["kind"] == "conv" and mapping.get("dataflow") == "row stationary":
        return map_conv_rows(name, layer["shape"], mapping, tensors, dram)
    if layer["kind"] == "conv":
        return map_conv(name, layer["shape"], mapping, tensors, dram)
    if layer["kind"] == "depthwise":
        return map_depthwise(name, layer["shape"], mapping, tensors, dram)
    if layer["kind"] == "fc":
        return map_fc(name, layer["shape"], layer["mapping"], tensors, dram)
    raise MappingError(f"unknown layer kind {layer['kind']}")
