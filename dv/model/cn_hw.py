import copy
import dataclasses
import math

import numpy as np

import cn_desc
from cn_desc import NODES, PES

FAULT_FETCH = 1
FAULT_DESC_INVALID = 2
FAULT_ROUTE_CONFLICT = 3
FAULT_LOAD_ERROR = 4
FAULT_STORE_ERROR = 5
FAULT_WATCHDOG = 7

MODE_INT8 = 0
MODE_INT4 = 1
MODE_E4M3 = 2
MODE_E5M2 = 3

RING_IDLE = 0
RING_RUNNING = 1
RING_FAULTED = 4

IACT_DEPTH = 32
WEIGHT_DEPTH = 32
PSUM_DEPTH = 16
BUFFER_DEPTH = 16
GLB_BYTES = 1 << 19
ADDR_MASK = (1 << 40) - 1
TILE_OVERHEAD = 40                # fill and pipeline cycles of a tile outside the sequencer, estimated


class ModelError(Exception):
    """A descriptor whose behaviour the specification leaves open, or a hang."""


class LayerFault(Exception):
    def __init__(self, code, address=0):
        super().__init__(f"fault {code}")
        self.code = code
        self.address = address


# DRAM

class Dram:
    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def read(self, address, length):
        out = bytearray(length)
        done = 0
        while done < length:
            a = (address + done) & ADDR_MASK
            page, offset = divmod(a, self.PAGE)
            take = min(length - done, self.PAGE - offset)
            if page in self.pages:
                out[done:done + take] = self.pages[page][offset:offset + take]
            done += take
        return bytes(out)

    def write(self, address, data):
        done = 0
        while done < len(data):
            a = (address + done) & ADDR_MASK
            page, offset = divmod(a, self.PAGE)
            take = min(len(data) - done, self.PAGE - offset)
            self.pages.setdefault(page, bytearray(self.PAGE))[offset:offset + take] = data[done:done + take]
            done += take

    def load_hex(self, path):
        with open(path) as f:
            for line in f:
                line = line.split("#")[0].split()
                if not line:
                    continue
                address = int(line[0], 16)
                self.write(address, int(line[1], 16).to_bytes(32, "little"))


# ROUTING

def node_position(node):
    return node // 4, node % 4


def route_outputs(source, destination):
    """Router outputs (node, direction) on the path, dimension-ordered along the row first."""
    row, col = node_position(source)
    dest_row, dest_col = node_position(destination)
    outputs = []
    while col != dest_col:
        step = 1 if dest_col > col else -1
        outputs.append((row * 4 + col, "E" if step > 0 else "W"))
        col += step
    while row != dest_row:
        step = 1 if dest_row > row else -1
        outputs.append((row * 4 + col, "S" if step > 0 else "N"))
        row += step
    outputs.append((destination, "L"))
    return outputs


def route_conflict(table):
    owner = {}
    for destination, source in enumerate(table):
        if source is None:
            continue
        for output in route_outputs(source, destination):
            if owner.setdefault(output, source) != source:
                return True
    return False


# NETWORK MODES

def network_mode(table):
    """Mode of a weight or iact routing table, by the mode table of the Networks section."""
    pairs = [(d, s) for d, s in enumerate(table) if s is not None]
    if not pairs:
        return None
    if all(d == s for d, s in pairs):
        return "high bandwidth"
    groups = {}
    for d, s in pairs:
        groups.setdefault(s, []).append(d)
    if len(groups) == 1:
        return "broadcast" if len(pairs) > 1 else "unicast"
    lines = []
    for source, members in groups.items():
        row, col = node_position(source)
        lines.append(all(node_position(d)[0] == row for d in members) or
                     all(node_position(d)[1] == col for d in members))
    return "grouped multicast" if all(lines) else "interleaved multicast"


def psum_mode(table):
    """Own psums, or the number of chains the psum table links."""
    pairs = [(d, s) for d, s in enumerate(table) if s is not None]
    if not pairs:
        return "own"
    ends = {d for d, _ in pairs} - {s for _, s in pairs}
    return "one chain" if len(ends) == 1 else f"{len(ends)} chains"


# DECODE CHECKS

def clamp_inverted(d):
    """The clamp bounds out of order, FP8 bounds by value (a NaN bound is never out of order)."""
    if d.mac_mode in (MODE_E4M3, MODE_E5M2):
        table = fp8_values("e4m3" if d.mac_mode == MODE_E4M3 else "e5m2")
        return bool(table[d.ppu.clamp_min & 0xFF] > table[d.ppu.clamp_max & 0xFF])
    return d.ppu.clamp_min > d.ppu.clamp_max


def check_descriptor(d):
    """Fault code of the decode checks, 0 when the descriptor may run."""
    if d.version != cn_desc.DESC_VERSION:
        return FAULT_DESC_INVALID
    if d.group_log2 > 4 or d.drain_dest in (1, 3):
        return FAULT_DESC_INVALID
    for table in d.routes:
        for destination, source in enumerate(table):
            if source is None:
                continue
            if not (d.node_mask >> destination & 1 and d.node_mask >> source & 1):
                return FAULT_DESC_INVALID
    psum_sources = [s for s in d.routes[cn_desc.PLANE_PSUM] if s is not None]
    if len(set(psum_sources)) != len(psum_sources):
        return FAULT_DESC_INVALID
    if any(s == n for n, s in enumerate(d.routes[cn_desc.PLANE_PSUM])):
        return FAULT_DESC_INVALID
    if clamp_inverted(d) or d.ppu.param_channels > 64:
        return FAULT_DESC_INVALID
    for stream in d.loads + [d.store]:
        if stream.enable and 0 in (stream.count1, stream.count2, stream.count3, stream.elem_bytes):
            return FAULT_DESC_INVALID
    if any(stream.enable and stream.elem_pad >= stream.elem_bytes for stream in d.loads):
        return FAULT_DESC_INVALID
    if d.store.enable and d.store.static:
        return FAULT_DESC_INVALID
    pool = d.pool
    if d.pooling and (pool.stride > 3 or pool.cut_columns >= pool.in_width or pool.cut_rows >= pool.in_height):
        return FAULT_DESC_INVALID
    for level in d.levels:
        if level.iact_release > IACT_DEPTH or level.weight_release > WEIGHT_DEPTH:
            return FAULT_DESC_INVALID

    # save bound
    save_words = int(np.prod(d.psum_write.counts)) if d.psum_write.enable else 0
    save = 32 * bin(d.node_mask).count("1") * save_words
    store = d.store
    half = store.elem_bytes * store.count1 * store.count2 * store.count3 if store.enable else 0
    if save + half > 65536 or (save_words and d.psum_write.base + save_words > 2048):
        return FAULT_DESC_INVALID

    if any(route_conflict(table) for table in d.routes):
        return FAULT_ROUTE_CONFLICT
    return 0


# TILE LOOP

def tile_indices(n, counts):
    t = []
    for count in counts:
        t.append(n % count)
        n //= count
    return t


def tile_first_last(t, counts, mask):
    first = all(t[l] == 0 for l in range(4) if mask >> l & 1)
    last = all(t[l] == counts[l] - 1 for l in range(4) if mask >> l & 1)
    return first, last


# DMA STREAMS

def stream_runs(s, t, half, padding=True):
    """Runs of one stream walk: the first global row and, per element, its DRAM address or None for padding."""
    tile_offset = sum(t[l] * s.tile_stride[l] for l in range(4))
    shift1 = sum(t[l] * s.coord1[l] for l in range(4))
    shift2 = sum(t[l] * s.coord2[l] for l in range(4))
    for i3 in range(s.count3):
        for i2 in range(s.count2):
            row = (s.glb_base + i2 * s.glb_stride2 + i3 * s.glb_stride3) & 0x7FFF
            if s.streaming and half == 1:
                row ^= 1 << 11
            c2 = s.origin2 + i2 + shift2 + (0 if s.slice else i3 * s.coord2_stride3)
            pad2 = s.extent2 != 0 and not 0 <= c2 < s.extent2
            elements = []
            for i1 in range(s.count1):
                c1 = s.origin1 + i1 + shift1
                pad = padding and (pad2 or (s.extent1 != 0 and not 0 <= c1 < s.extent1))
                a = (s.dram_base + i1 * s.stride1 + i2 * s.stride2 + i3 * s.stride3 + tile_offset) & ADDR_MASK
                elements.append(None if pad else a)
            yield row, elements


def glb_write_run(glb, row, data):
    rows = (len(data) + 15) // 16
    for k in range(rows):
        target = ((row + k) & 0x7FFF) * 16
        chunk = data[16 * k:16 * k + 16]
        glb[target:target + len(chunk)] = np.frombuffer(chunk, dtype=np.uint8)


def glb_read_run(glb, row, length):
    out = bytearray()
    k = 0
    while len(out) < length:
        target = ((row + k) & 0x7FFF) * 16
        out += glb[target:target + 16].tobytes()
        k += 1
    return bytes(out[:length])


def overlaps(ranges, address, length):
    return any(address < start + size and start < address + length for start, size in ranges)


def slice_runs(s, t, half, padding=True):
    """Walk of a channel-slice stream: level 3 innermost, each element from byte 0 of its own rows."""
    rows_per_element = (s.elem_bytes + 15) // 16
    runs = [elements for _, elements in stream_runs(s, t, half, padding)]
    for i2 in range(s.count2):
        for i1 in range(s.count1):
            for i3 in range(s.count3):
                row = (s.glb_base + i2 * s.glb_stride2 + i3 * s.glb_stride3 + i1 * rows_per_element) & 0x7FFF
                if s.streaming and half == 1:
                    row ^= 1 << 11
                yield row, [runs[i3 * s.count2 + i2][i1]]


def run_load(s, t, half, dram, glb, read_errors):
    """Runs one load stream. Returns the 32-byte blocks requested, in order."""
    blocks = []
    previous = None
    size = s.elem_bytes
    pad_element = bytes([s.pad_value]) * size
    walk = slice_runs(s, t, half) if s.slice else stream_runs(s, t, half)
    data = size - s.elem_pad
    for row, elements in walk:
        run = bytearray()
        for a in elements:
            # the element pad bytes and the bytes at or above the read limit are padding
            read = 0 if a is None else data if not s.limit else max(0, min(data, s.limit - a))
            if read == 0:
                run += pad_element
                continue
            for block in range(a >> 5, ((a + read - 1) >> 5) + 1):
                if block != previous:
                    blocks.append(block << 5)
                    if overlaps(read_errors, block << 5, 32):
                        raise LayerFault(FAULT_LOAD_ERROR, block << 5)
                    previous = block
            run += dram.read(a, read) + bytes([s.pad_value]) * (size - read)
        tail = (-len(run)) % 16
        run += bytes([s.pad_value]) * tail
        glb_write_run(glb, row, bytes(run))
    return blocks


def run_store(s, t, half, dram, glb, write_errors):
    if s.short_rows and t[s.short_level] == s.short_index:
        s = dataclasses.replace(s, count2=s.short_rows)
    size = s.elem_bytes
    written = 0
    walk = slice_runs(s, t, half, padding=False) if s.slice else stream_runs(s, t, half, padding=False)
    for row, elements in walk:
        run = glb_read_run(glb, row, size * len(elements))
        for k, a in enumerate(elements):
            if overlaps(write_errors, a & ~31, 32):
                raise LayerFault(FAULT_STORE_ERROR, a & ~31)
            dram.write(a, run[k * size:(k + 1) * size])
            written += size
    return written


# NETWORK SOURCES

def nest_steps(counts, strides):
    idx = np.indices(counts).reshape(len(counts), -1)
    return idx, sum(idx[l] * strides[l] for l in range(len(counts)))


def source_tags(src):
    idx, _ = nest_steps(src.counts, src.strides)
    row = (src.tag_row + sum(idx[l] * src.row_steps[l] for l in range(4))) % 16
    col = (src.tag_col + sum(idx[l] * src.col_steps[l] for l in range(4))) % 16
    tags = np.stack([np.stack([row, col], axis=1),
                     np.stack([(row + src.entry1_row) % 16, (col + src.entry1_col) % 16], axis=1)], axis=1)
    return tags                   # words x entry x (row, col)


def source_words(src, node, half, glb, rank=0):
    _, offsets = nest_steps(src.counts, src.strides)
    if src.resident:
        offsets = offsets + rank * int(np.prod(src.counts))
    rows = (src.base + offsets) & 0xFFF
    if src.streaming and half == 1:
        rows ^= 1 << 11
    addresses = (node << 16) + rows * 16
    data = glb[addresses[:, None] + np.arange(16)[None, :]]
    return data.reshape(-1, 2, 8)


# CLUSTER

class Cluster:
    """Per-layer cluster configuration: PE binding, entry selection and the sequencer schedule."""

    zero_weight_specials = 0      # FP8 products of a zero weight and a NaN or infinite iact, over every run
    ieee_zero_products = False    # IEEE 754 products for zero weights, to show that a case depends on the rule

    def __init__(self, d):
        self.d = d
        self.enabled = [pe for pe in range(PES) if d.pe_mask >> pe & 1]
        self.tags = [source_tags(src) if src.enable else None for src in d.sources]
        self.take = {}
        for plane in range(4):
            if self.tags[plane] is None:
                continue
            tags = self.tags[plane]
            for pe in self.enabled:
                bound = d.weight_plane[pe] if plane < 2 else d.iact_plane[pe]
                if bound != plane % 2:
                    continue
                ids = d.pe_ids[pe]
                id_row, id_col = (ids.weight_row, ids.weight_col) if plane < 2 else (ids.iact_row, ids.iact_col)
                match = (((id_row == 15) | (tags[:, :, 0] == id_row))
                         & ((id_col == 15) | (tags[:, :, 1] == id_col)))
                self.take[plane, pe] = match
        self.schedule()

    def plane_of(self, pe, kind):
        if kind == "iact":
            return 2 + self.d.iact_plane[pe]
        return self.d.weight_plane[pe]

    def schedule(self):
        levels = self.d.levels
        counts = [level.count for level in levels]
        steps = int(np.prod(counts))
        if steps > 4_000_000:
            raise ModelError("sequencer nest too long for the model")
        idx = np.indices(counts).reshape(6, steps)
        last = [idx[k] == counts[k] - 1 for k in range(6)]
        inner_last = []
        for k in range(6):
            flag = np.ones(steps, dtype=bool)
            for j in range(k + 1, 6):
                flag &= last[j]
            inner_last.append(flag)
        a = sum(idx[k] * levels[k].iact_stride for k in range(6))
        woff = sum(idx[k] * levels[k].weight_stride for k in range(6))
        pentry = sum(idx[k] * levels[k].psum_stride for k in range(6))
        if (a < 0).any() or (woff < 0).any() or (pentry < 0).any() or (pentry >= PSUM_DEPTH).any():
            raise ModelError("sequencer address outside its register file")
        reduce = [k for k in range(6) if levels[k].reduce]
        init = np.ones(steps, dtype=bool)
        drain = np.ones(steps, dtype=bool)
        for k in reduce:
            init &= idx[k] == 0
            drain &= last[k]
        release_iact = sum(inner_last[k].astype(np.int64) * levels[k].iact_release for k in range(6))
        release_weight = sum(inner_last[k].astype(np.int64) * levels[k].weight_release for k in range(6))
        self.iact_head = np.concatenate([[0], np.cumsum(release_iact)])
        self.weight_head = np.concatenate([[0], np.cumsum(release_weight)])
        self.iact_index = self.iact_head[:-1] + (a >> 3)
        self.iact_byte = a & 7
        self.weight_index = self.weight_head[:-1] + woff
        self.psum_entry = pentry
        self.init = init
        self.drain = drain
        self.steps = steps

    # FLOW

    def flow_check(self, routes, nodes):
        """Runs the fill, credits and lockstep sequencer by counts only, and reports a hang."""
        planes = range(4)
        sources = {}
        for plane in planes:
            for destination in nodes:
                source = routes[plane][destination]
                if source is None or self.tags[plane] is None:
                    continue
                sources.setdefault((plane, source), []).append(destination)
        words = {plane: (0 if self.tags[plane] is None else len(self.tags[plane])) for plane in planes}
        sent = {key: 0 for key in sources}
        feeding = {}
        for (plane, source), destinations in sources.items():
            for destination in destinations:
                feeding[plane, destination] = (plane, source)
        buffered = {key: 0 for key in feeding}
        popped = {key: 0 for key in feeding}
        arrived = {(node, kind, pe): 0 for node in nodes for kind in ("iact", "weight") for pe in self.enabled}
        step = {node: 0 for node in nodes}
        counts = {}
        for (plane, pe), match in self.take.items():
            counts[plane, pe] = match.sum(axis=1)

        def held(node, kind, pe):
            head = self.iact_head if kind == "iact" else self.weight_head
            return arrived[node, kind, pe] - head[step[node]]

        progress = True
        while progress:
            progress = False
            for key, destinations in sources.items():
                plane, _ = key
                while sent[key] < words[plane] and all(buffered[plane, d] < BUFFER_DEPTH for d in destinations):
                    sent[key] += 1
                    for d in destinations:
                        buffered[plane, d] += 1
                    progress = True
            for (plane, node), _ in feeding.items():
                kind = "weight" if plane < 2 else "iact"
                depth = WEIGHT_DEPTH if plane < 2 else IACT_DEPTH
                while buffered[plane, node]:
                    w = popped[plane, node]
                    takers = [(pe, int(counts[plane, pe][w])) for pe in self.enabled
                              if (plane, pe) in counts and counts[plane, pe][w]]
                    if any(held(node, kind, pe) + k > depth for pe, k in takers):
                        break
                    for pe, k in takers:
                        arrived[node, kind, pe] += k
                    popped[plane, node] += 1
                    buffered[plane, node] -= 1
                    progress = True
            for node in nodes:
                while step[node] < self.steps:
                    t = step[node]
                    if any(arrived[node, "iact", pe] <= self.iact_index[t]
                           or arrived[node, "weight", pe] <= self.weight_index[t] for pe in self.enabled):
                        break
                    step[node] += 1
                    progress = True
                    for pe in self.enabled:
                        if held(node, "iact", pe) < 0 or held(node, "weight", pe) < 0:
                            raise ModelError("a release passes entries that have not arrived")
        done = (all(step[node] == self.steps for node in nodes)
                and all(sent[key] == words[key[0]] for key in sources)
                and all(buffered[key] == 0 for key in buffered))
        return done

    # DATA

    def pe_streams(self, words_by_plane):
        streams = {}
        for (plane, pe), match in self.take.items():
            data = words_by_plane.get(plane)
            if data is None:
                continue
            streams[plane, pe] = data[match]
        return streams

    def run(self, words_by_plane):
        """Drain words of one tile: a list of int64 arrays of eight lanes (FP32 bit patterns in the FP8 modes)."""
        d = self.d
        streams = self.pe_streams(words_by_plane)
        steps = self.steps
        int4_pairs = d.mac_mode == MODE_INT4 and not d.elementwise
        entries = self.psum_entry % 8 if int4_pairs else self.psum_entry
        operands = {}
        for pe in self.enabled:
            iact = streams.get((self.plane_of(pe, "iact"), pe), np.zeros((0, 8), dtype=np.uint8))
            weight = streams.get((self.plane_of(pe, "weight"), pe), np.zeros((0, 8), dtype=np.uint8))
            if steps and (self.iact_index.max() >= len(iact) or self.weight_index.max() >= len(weight)):
                raise LayerFault(FAULT_WATCHDOG)
            w = weight[self.weight_index]
            x = iact[self.iact_index] if d.elementwise else iact[self.iact_index, self.iact_byte][:, None]
            operands[pe] = x, w
        if d.mac_mode in (MODE_E4M3, MODE_E5M2):
            sums = self.accumulate_fp8(operands, entries)
        else:
            sums = {}
            for pe, (x, w) in operands.items():
                x = x.view(np.int8).astype(np.int64)
                if d.mac_mode == MODE_INT4:
                    w = int4_weights(w)[:, :8 if d.elementwise else 16]
                else:
                    w = w.view(np.int8).astype(np.int64)
                sums[pe] = self.accumulate(x * w, entries)

        # Each INT4 drain step hands over file word 2e (accumulators 0-7) and then 2e+1 (8-15).
        words = []
        group = 1 << d.group_log2
        halves = (0, 1) if int4_pairs else (0,)
        fp8 = d.mac_mode in (MODE_E4M3, MODE_E5M2)
        for t in np.nonzero(self.drain)[0]:
            for half in halves:
                for g in range(0, PES, group):
                    members = [pe for pe in range(g, g + group) if pe in sums]
                    if not members:
                        continue
                    if not fp8:
                        words.append(sum(sums[pe][t, 8 * half:8 * half + 8] for pe in members))
                        continue
                    # FP8 groups add in a balanced tree, a disabled PE giving -0
                    level = [sums[pe][t, 0:8] if pe in sums else np.full(8, 0x80000000, np.int64)
                             for pe in range(g, g + group)]
                    while len(level) > 1:
                        level = [fp32_add_bits(a, b) for a, b in zip(level[0::2], level[1::2])]
                    words.append(level[0])
        return words

    def accumulate(self, products, entries):
        """Psum entry value after each step, with init restarting the entry."""
        out = np.zeros_like(products)
        for entry in np.unique(entries):
            where = np.nonzero(entries == entry)[0]
            running = np.cumsum(products[where], axis=0)
            starts = np.where(self.init[where], np.arange(len(where)), 0)
            starts = np.maximum.accumulate(starts)
            before = np.where(starts[:, None] > 0, running[np.maximum(starts - 1, 0)], 0)
            out[where] = running - before
        return out

    def accumulate_fp8(self, operands, entries):
        """FP32 psums of every PE after each step, one binary32 add per step in issue order."""
        kind = "e4m3" if self.d.mac_mode == MODE_E4M3 else "e5m2"
        table = fp8_values(kind)
        pes = list(operands)
        steps = self.steps
        x = np.stack([np.broadcast_to(table[operands[pe][0]], (steps, 8)) for pe in pes])
        w = np.stack([table[operands[pe][1]] for pe in pes])
        # a zero weight of either sign gives -0 whatever the iact
        zero_weight = np.stack([(operands[pe][1] & 0x7F) == 0 for pe in pes])
        Cluster.zero_weight_specials += int((zero_weight & ~np.isfinite(x)).sum())
        if Cluster.ieee_zero_products:
            zero_weight[:] = False
        with np.errstate(invalid="ignore", over="ignore"):
            products = np.where(zero_weight, np.float32(-0.0), x * w).astype(np.float32)
            files = np.zeros((PSUM_DEPTH, len(pes), 8), dtype=np.float32)
            out = np.zeros((len(pes), steps, 8), dtype=np.uint32)
            for t in range(steps):
                e = entries[t]
                value = products[:, t] if self.init[t] else np.float32(files[e] + products[:, t])
                value = np.where(np.isnan(value), np.uint32(FP32_NAN).view(np.float32), value)
                files[e] = value
                out[:, t] = value.view(np.uint32)
        return {pe: out[k].astype(np.int64) for k, pe in enumerate(pes)}


# NUMBER FORMATS

FP32_NAN = 0x7FC00000
FP8_FIELDS = {"e4m3": (4, 3, 7, 0x7E), "e5m2": (5, 2, 15, 0x7B)}   # exponent and fraction bits, bias, largest


def fp32_flush(bits):
    """Exponent field 0 read as a zero of the same sign."""
    return np.where(bits & 0x7F800000, bits, bits & 0x80000000)


def fp32_add_bits(a, b):
    """Lane-wise accumulation add of two words of FP32 patterns: ties to even, flushed, NaN as 0x7FC00000."""
    a = fp32_flush(np.atleast_1d(np.asarray(a, np.int64) & 0xFFFFFFFF).astype(np.uint32))
    b = fp32_flush(np.atleast_1d(np.asarray(b, np.int64) & 0xFFFFFFFF).astype(np.uint32))
    with np.errstate(invalid="ignore", over="ignore", under="ignore"):
        total = np.float32(a.view(np.float32) + b.view(np.float32))
    bits = fp32_flush(np.atleast_1d(total).view(np.uint32))
    return np.where(np.isnan(total), np.uint32(FP32_NAN), bits).astype(np.int64)


def int4_weights(entries):
    """Sixteen signed nibbles per 8-byte entry, weight k in nibble k mod 2 of byte k / 2."""
    nibbles = np.stack([entries & 15, entries >> 4], axis=-1).reshape(entries.shape[0], 16).astype(np.int64)
    return nibbles - ((nibbles & 8) << 1)


def fp8_values(kind):
    """FP32 value of each of the 256 FP8 bytes."""
    exponent_bits, fraction_bits, bias, _ = FP8_FIELDS[kind]
    top = (1 << exponent_bits) - 1
    values = []
    for byte in range(256):
        exponent = byte >> fraction_bits & top
        fraction = byte & ((1 << fraction_bits) - 1)
        if exponent == top and (kind == "e5m2" or fraction == (1 << fraction_bits) - 1):
            magnitude = float("nan") if fraction else float("inf")
        elif exponent == 0:
            magnitude = math.ldexp(fraction, 1 - bias - fraction_bits)
        else:
            magnitude = math.ldexp(fraction + (1 << fraction_bits), exponent - bias - fraction_bits)
        values.append(-magnitude if byte & 0x80 else magnitude)
    return np.array(values, dtype=np.float32)


def fp32_to_fp8(bits, kind):
    """Output conversion of one FP32 pattern: nearest even, saturation, 0x7F for NaN."""
    largest = FP8_FIELDS[kind][3]
    exponent = bits >> 23 & 0xFF
    fraction = bits & 0x7FFFFF
    if exponent == 0xFF:
        return 0x7F if fraction else (bits >> 31 & 1) << 7 | largest
    significand, scale = (fraction, -149) if exponent == 0 else (fraction | 1 << 23, exponent - 150)
    return fp8_round(bits >> 31 & 1, significand, scale, kind)


def fp8_round(negative, significand, scale, kind):
    """FP8 byte of (-1)^negative * significand * 2^scale: nearest even, saturation, a zero keeps its sign."""
    _, fraction_bits, bias, largest = FP8_FIELDS[kind]
    sign = negative << 7
    if significand == 0:
        return sign
    quantum = max(scale + significand.bit_length() - 1, 1 - bias) - fraction_bits
    shift = quantum - scale
    if shift <= 0:
        count = significand << -shift
    else:
        count, rest = divmod(significand, 1 << shift)
        half = 1 << (shift - 1)
        count += rest > half or (rest == half and count & 1)
    if count == 0:
        return sign
    if count >> (fraction_bits + 1):
        count >>= 1
        quantum += 1
    if count >> fraction_bits == 0:
        return sign | count
    code = (quantum + fraction_bits + bias) << fraction_bits | (count - (1 << fraction_bits))
    return sign | min(code, largest)


def wrap32(values):
    return ((np.asarray(values, dtype=np.int64) + (1 << 31)) & 0xFFFFFFFF) - (1 << 31)


# POST-PROCESSOR

def round_shift(p, shift):
    if shift >= 48:
        return np.zeros_like(p)
    if shift == 0:
        return p
    q = p >> shift
    rem = p - (q << shift)
    half = 1 << (shift - 1)
    return q + ((rem > half) | ((rem == half) & ((q & 1) == 1)))


def ppu_records(ppu, node, half, glb):
    records = []
    for k in range(ppu.param_channels):
        row = (ppu.param_base + k // 2) & 0xFFF
        if ppu.param_streaming and half == 1:
            row ^= 1 << 11
        at = (node << 16) + row * 16 + 8 * (k % 2)
        records.append(glb[at:at + 8].tobytes())
    return records


def ppu_params(ppu, node, half, glb):
    return [(int.from_bytes(raw[0:4], "little", signed=True), int.from_bytes(raw[4:6], "little"), raw[6] & 63)
            for raw in ppu_records(ppu, node, half, glb)]


def fp32_operand(raw):
    """A bias or scale: binary32, with a subnormal read as zero of the same sign."""
    bits = int.from_bytes(raw, "little")
    if bits >> 23 & 0xFF == 0:
        bits &= 0x80000000
    return np.uint32(bits).view(np.float32)


def fp8_lane(psum_bits, record, low, high, kind):
    with np.errstate(invalid="ignore", over="ignore", under="ignore"):
        t = np.float32(np.uint32(psum_bits).view(np.float32) + fp32_operand(record[0:4]))
        u = np.float32(t * fp32_operand(record[4:8]))
    if u < low:
        u = low
    if u > high:
        u = high
    return fp32_to_fp8(int(np.float32(u).view(np.uint32)), kind)


def ppu_unit(d, word, records, channel):
    """The eight output bytes of one psum word whose lane 0 uses channel."""
    ppu = d.ppu
    out = bytearray(8)
    fp8 = d.mac_mode in (MODE_E4M3, MODE_E5M2)
    if fp8:
        kind = "e4m3" if d.mac_mode == MODE_E4M3 else "e5m2"
        table = fp8_values(kind)
        low, high = table[ppu.clamp_min & 0xFF], table[ppu.clamp_max & 0xFF]
    for lane in range(8):
        k = (channel + lane) % 64
        if k >= len(records):
            raise ModelError("a lane uses a channel beyond the parameter count")
        if fp8:
            out[lane] = fp8_lane(int(word[lane]) & 0xFFFFFFFF, records[k], low, high, kind)
            continue
        bias = int.from_bytes(records[k][0:4], "little", signed=True)
        multiplier = int.from_bytes(records[k][4:6], "little")
        shift = records[k][6] & 63
        s = int(wrap32(int(word[lane]) + bias))
        q = int(round_shift(np.int64(s * multiplier), shift))
        out[lane] = min(max(q + ppu.zero_point, ppu.clamp_min), ppu.clamp_max) & 0xFF
    return bytes(out)


def output_unit(ppu, half, unit):
    unit &= 0x1FFF
    if ppu.out_streaming and half == 1:
        unit ^= 1 << 12
    return unit


def ppu_run(d, node, half, glb, words):
    ppu = d.ppu
    records = ppu_records(ppu, node, half, glb)
    idx, offsets = nest_steps(ppu.counts, ppu.out_strides)
    channels = (ppu.chan_base + sum(idx[l] * ppu.chan_steps[l] for l in range(4))) % 64
    if len(words) != idx.shape[1]:
        raise LayerFault(FAULT_WATCHDOG)
    for j, word in enumerate(words):
        at = (node << 16) + output_unit(ppu, half, ppu.out_base + int(offsets[j])) * 8
        glb[at:at + 8] = np.frombuffer(ppu_unit(d, word, records, int(channels[j])), dtype=np.uint8)


# POOLING

POOL_RECIPROCALS = (32768, 16384, 10923, 8192, 6554, 5461, 4681, 4096, 3641)


def pool_run(d, node, half, glb, row_first=True, row_last=True):
    """Pools the tile's output block in the GLB into the units that follow it.

    Across row tiles, rows above the block are the last rows of the previous
    row tile's block in the other half, and only the first and last row tiles
    pad the top and bottom. Columns past the valid width, and rows past the
    valid height at the last row tile, are padding.
    """
    p, ppu = d.pool, d.ppu
    fp8 = d.mac_mode in (MODE_E4M3, MODE_E5M2)
    kind = "e4m3" if d.mac_mode == MODE_E4M3 else "e5m2"
    table = fp8_values(kind) if fp8 else None
    pitch = 2 * p.groups if p.sparse else p.groups
    block = p.in_width * p.in_height * pitch
    first_row = p.skip_first if p.cross and row_first else 0
    rows = p.out_height + (p.extra_last if p.cross and row_last else 0)

    def address(unit, other=False):
        return (node << 16) + output_unit(ppu, half ^ other, ppu.out_base + unit) * 8

    height = p.in_height - p.cut_rows if row_last else p.in_height
    width = p.in_width - p.cut_columns

    def inside(y):
        if not p.cross:
            return 0 <= y < height
        return (y >= 0 or not row_first) and (y < height or not row_last)

    for yo in range(first_row, rows):
        for xo in range(p.out_width):
            cells = []
            for r in range(p.window):
                for c in range(p.window):
                    y, x = yo * p.stride - p.top + r, xo * p.stride - p.left + c
                    if inside(y) and 0 <= x < width:
                        cells.append((y, x))
            for g in range(p.groups):
                units = [glb[address(((y + p.in_height if y < 0 else y) * p.in_width + x) * pitch + g, y < 0):][:8]
                         for y, x in cells]
                out = bytearray([ppu.zero_point & 0xFF if p.average else 0] * 8)
                for lane in range(8 if cells else 0):
                    values = [int(u[lane]) for u in units]
                    if fp8 and p.average:
                        count = p.window * p.window if p.count_padded else len(cells)
                        out[lane] = pool_average_fp8(values, table, count, kind)
                    elif fp8:
                        out[lane] = pool_max_fp8(values, table)
                    elif p.average:
                        signed = [v - 256 if v > 127 else v for v in values]
                        total = sum(v - ppu.zero_point for v in signed)
                        count = p.window * p.window if p.count_padded else len(cells)
                        q = int(round_shift(np.int64(total * POOL_RECIPROCALS[count - 1]), 15))
                        out[lane] = min(max(q + ppu.zero_point, -128), 127) & 0xFF
                    else:
                        out[lane] = max(v - 256 if v > 127 else v for v in values) & 0xFF
                at = address(block + (yo * p.out_width + xo) * pitch + g)
                glb[at:at + 8] = np.frombuffer(bytes(out), dtype=np.uint8)


def pooled_store(d, t):
    """The store stream of a tile pooled across row tiles, with the pixels of the first and last row tiles."""
    s = copy.copy(d.store)
    if t[1] == 0:
        skip = d.pool.skip_first * d.pool.out_width
        s.count3 = (s.count3 - skip) & 0xFFFF
        s.glb_base = (s.glb_base + skip * s.glb_stride3) & 0x7FFF
        s.dram_base = (s.dram_base + skip * s.stride3) & ADDR_MASK
    if t[1] == d.tile_counts[1] - 1:
        s.count3 = (s.count3 + d.pool.extra_last * d.pool.out_width) & 0xFFFF
    return s


def pool_average_fp8(values, table, count, kind):
    """Exact sum of the elements times R[count] / 2^15, rounded once to FP8."""
    elements = table[values]
    if np.isnan(elements).any():
        return 0x7F
    infinite = elements[np.isinf(elements)]
    if len(infinite):
        if len(set(np.sign(infinite))) > 1:
            return 0x7F
        return (0x80 if infinite[0] < 0 else 0) | FP8_FIELDS[kind][3]
    # every FP8 value is a whole number of 2^-16
    total = sum(int(v * 65536) for v in elements.astype(np.float64))
    v = total * POOL_RECIPROCALS[count - 1]
    return fp8_round(1 if v < 0 else 0, abs(v), -31, kind)


def pool_max_fp8(values, table):
    if any(np.isnan(table[v]) for v in values):
        return 0x7F
    best = values[0]
    for v in values[1:]:
        if table[v] > table[best]:
            best = v
    return best


# PSUM REGION

def psum_rows(nest):
    _, offsets = nest_steps(nest.counts, nest.strides)
    return (nest.base + offsets) & 0x7FF


def psum_read(glb, node, row):
    low = (node << 16) + row * 16
    high = (node << 16) + (1 << 15) + row * 16
    data = np.concatenate([glb[low:low + 16], glb[high:high + 16]])
    return data.view(np.int32).astype(np.int64)


def psum_write(glb, node, row, word):
    data = wrap32(word).astype(np.int32).view(np.uint8)
    low = (node << 16) + row * 16
    high = (node << 16) + (1 << 15) + row * 16
    glb[low:low + 16] = data[:16]
    glb[high:high + 16] = data[16:]


# LAYER

class LayerRun:
    """One layer from a decoded descriptor: prologue, tile loop, stores."""

    def __init__(self, d, dram, read_errors=(), write_errors=()):
        self.d = d
        self.dram = dram
        self.read_errors = list(read_errors)
        self.write_errors = list(write_errors)
        self.glb = np.zeros(GLB_BYTES, dtype=np.uint8)
        self.nodes = [n for n in range(NODES) if d.node_mask >> n & 1]
        self.read_blocks = []
        self.bytes_written = 0
        self.tiles = 0
        self.tile_cycles = []

    def load(self, n, static):
        d = self.d
        t = [0] * 4 if static else tile_indices(n, d.tile_counts)
        for s in d.loads:
            if s.enable and s.static == static:
                self.read_blocks += run_load(s, t, 0 if static else n % 2, self.dram, self.glb, self.read_errors)

    def store(self, n):
        d = self.d
        if d.store.enable:
            t = tile_indices(n, d.tile_counts)
            s = d.store
            if d.pooling and d.pool.cross:
                s = pooled_store(d, t)
            self.bytes_written += run_store(s, t, n % 2, self.dram, self.glb, self.write_errors)

    def compute(self, n, cluster):
        d = self.d
        t = tile_indices(n, d.tile_counts)
        first, last = tile_first_last(t, d.tile_counts, d.tile_reduce_mask)
        half = n % 2
        drained = {}
        for node in self.nodes:
            words_by_plane = {}
            for plane in range(4):
                source = d.routes[plane][node]
                if source is None or not d.sources[plane].enable:
                    continue
                rank = t[0] + d.tile_counts[0] * t[1]
                words_by_plane[plane] = source_words(d.sources[plane], source, half, self.glb, rank)
            drained[node] = cluster.run(words_by_plane)
        words = max(len(w) for w in drained.values())
        self.tile_cycles.append(cluster.steps + words // 2 + TILE_OVERHEAD)

        add = fp32_add_bits if d.mac_mode in (MODE_E4M3, MODE_E5M2) else np.add
        psum_table = d.routes[cn_desc.PLANE_PSUM]
        senders = {s: dest for dest, s in enumerate(psum_table) if s is not None}
        network = {}
        pending = list(self.nodes)
        while pending:
            ready = [n for n in pending if psum_table[n] is None or psum_table[n] in network]
            if not ready:
                # every cluster of the cycle waits for its psum-in word, so none drains
                raise LayerFault(FAULT_WATCHDOG)
            for node in ready:
                pending.remove(node)
                words = drained[node]
                if psum_table[node] is not None:
                    incoming = network[psum_table[node]]
                    if len(incoming) != len(words):
                        raise LayerFault(FAULT_WATCHDOG)
                    words = [add(w, x) for w, x in zip(words, incoming)]
                if (not first or d.psum_in_glb) and node not in senders:
                    rows = psum_rows(d.psum_read)
                    if not d.psum_read.enable or len(rows) < len(words):
                        raise LayerFault(FAULT_WATCHDOG)
                    words = [add(w, psum_read(self.glb, node, int(rows[i]))) for i, w in enumerate(words)]
                words = [wrap32(w) for w in words]
                if node in senders:
                    network[node] = words
                elif not last or d.drain_dest == cn_desc.DRAIN_GLB:
                    rows = psum_rows(d.psum_write)
                    if not d.psum_write.enable or len(rows) < len(words):
                        raise LayerFault(FAULT_WATCHDOG)
                    for i, w in enumerate(words):
                        psum_write(self.glb, node, int(rows[i]), w)
                else:
                    if not d.ppu.enable:
                        raise LayerFault(FAULT_WATCHDOG)
                    ppu_run(d, node, half, self.glb, words)
                    if d.pooling:
                        # The row tile comes from the rank. The pass runs at the last
                        # tile of a reduction, so channel tiles on level 0 end at count0 - 1.
                        count0 = d.tile_counts[0]
                        rank = (t[0] + count0 * t[1]) & 0xFF
                        pool_run(d, node, half, self.glb, rank == count0 - 1,
                                 rank == (count0 * d.tile_counts[1] - 1) & 0xFF)
        self.tiles += 1
        return last

    def replay_tile(self, start):
        """The tile a resume at tile start computes again first without its store, or None.

        A layer that pools across row tiles resumes at a row tile t > 0 by
        running row tile t - 1 again, which rebuilds the block in the other
        half that the pooling pass of tile t reads as the previous row tile.
        """
        d = self.d
        if not (d.pooling and d.pool.cross) or tile_indices(start, d.tile_counts)[1] == 0:
            return None
        return start - d.tile_counts[0]

    def run(self, start=0, stop=None):
        """Runs tiles start to stop - 1 in the most overlapped order the tile rules allow.

        start is the next tile of a resumed context, with the prologue run
        again, and stop the first tile that does not start when a higher ring
        preempts the layer. The stores of the tiles that ran are made.
        """
        d = self.d
        cluster = Cluster(d)
        if not cluster.flow_check(d.routes, self.nodes):
            raise LayerFault(FAULT_WATCHDOG)
        if d.pooling and d.pool.cross and d.tile_counts[0] != 1:
            raise ModelError("a layer that pools across row tiles has more than one tile on level 0")
        total = int(np.prod(d.tile_counts))
        stop = total if stop is None else stop
        replay = self.replay_tile(start) if start else None
        tiles = ([] if replay is None else [replay]) + list(range(start, stop))
        # a per-tile load stream with one copy holds the next load until the compute tile ends
        ahead = 1 if any(s.enable and not s.static and not s.streaming for s in d.loads) else 2
        # an output with one copy holds the next compute tile until its store has read the GLB
        one_copy = (d.ppu.enable and not d.ppu.out_streaming) or d.drain_dest == cn_desc.DRAIN_GLB
        behind = 0 if one_copy else 1
        self.load(0, static=True)
        for n in tiles[:ahead]:
            self.load(n, static=False)
        lasts = {}
        for k, n in enumerate(tiles):
            lasts[n] = self.compute(n, cluster)
            if k + ahead < len(tiles):
                self.load(tiles[k + ahead], static=False)
            if k >= behind and lasts[tiles[k - behind]] and tiles[k - behind] != replay:
                self.store(tiles[k - behind])
        if behind and tiles and lasts[tiles[-1]] and tiles[-1] != replay:
            self.store(tiles[-1])


# INSTANCE

class Instance:
    """Command processor, rings and registers, run at entry granularity."""

    def __init__(self, dram):
        self.dram = dram
        self.read_errors = []
        self.write_errors = []
        self.reset()

    def reset(self):
        self.ctrl = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.fault_info = 0
        self.fault_desc = 0
        self.fault_addr = 0
        self.layers_done = 0
        self.tiles_done = 0
        self.tile_limit = [0, 0]  # shadow, active
        self.watchdog = [0x10000, 0x10000]
        self.tile_overruns = 0
        self.bytes_read = 0
        self.load_blocks = set()
        self.rings = [dict(base=0, size=0, head=0, tail=0, state=RING_IDLE) for _ in range(4)]

    # REGISTERS

    def reg_write(self, offset, value):
        if offset == 0x008:
            self.ctrl = value & 3
        elif offset == 0x010:
            self.irq_status &= ~value
        elif offset == 0x014:
            self.irq_enable = value & 0x7FF
        elif offset == 0x040:
            self.fault_info &= 0x7FFFFFFF
        elif offset == 0x020:
            self.tile_limit[0] = value
        elif offset == 0x028:
            self.watchdog[0] = value
        elif 0x100 <= offset < 0x180:
            ring = self.rings[(offset - 0x100) // 0x20]
            field = (offset - 0x100) % 0x20
            if field == 0x00:
                ring["base"] = (ring["base"] & ~0xFFFFFFFF) | (value & 0xFFFFFFE0)
            elif field == 0x04:
                ring["base"] = (ring["base"] & 0xFFFFFFFF) | (value & 0xFF) << 32
            elif field == 0x08:
                ring["size"] = min(value & 15, 12)
            elif field == 0x0C:
                ring["head"] = (value & 0xFFF) % (1 << ring["size"])
            elif field == 0x14 and value >> 31 and ring["state"] == RING_FAULTED:
                ring["state"] = RING_IDLE

    def reg_read(self, offset):
        if offset == 0x000:
            return 0x434E5055
        if offset == 0x004:
            return 0x00010000
        if offset == 0x008:
            return self.ctrl
        if offset == 0x00C:
            halted = self.ctrl >> 1 & 1
            return 1 | 2 | halted << 2
        if offset == 0x010:
            return self.irq_status
        if offset == 0x014:
            return self.irq_enable
        if offset == 0x040:
            return self.fault_info
        if offset == 0x044:
            return self.fault_desc & 0xFFFFFFFF
        if offset == 0x048:
            return self.fault_desc >> 32
        if offset in (0x020, 0x024):
            return self.tile_limit[offset == 0x024]
        if offset in (0x028, 0x02C):
            return self.watchdog[offset == 0x02C]
        if offset == 0x088:
            return self.layers_done
        if offset == 0x090:
            return self.tile_overruns
        if offset == 0x08C:
            return self.tiles_done
        if 0x100 <= offset < 0x180:
            ring = self.rings[(offset - 0x100) // 0x20]
            field = (offset - 0x100) % 0x20
            values = {0x00: ring["base"] & 0xFFFFFFFF, 0x04: ring["base"] >> 32, 0x08: ring["size"],
                      0x0C: ring["head"], 0x10: ring["tail"], 0x14: ring["state"]}
            if field in values:
                return values[field]
        return None

    # EXECUTION

    def has_work(self, r):
        ring = self.rings[r]
        return ring["head"] != ring["tail"] and ring["state"] != RING_FAULTED

    def run(self):
        """Serves rings until none has work."""
        while self.ctrl & 1 and not self.ctrl & 2:
            ready = [r for r in range(4) if self.has_work(r)]
            if not ready:
                return
            self.execute(ready[0])

    def fault(self, r, code, descriptor, address=0):
        ring = self.rings[r]
        ring["state"] = RING_FAULTED
        self.fault_info = code | r << 8 | 1 << 31
        self.fault_desc = descriptor
        self.fault_addr = address
        self.irq_status |= 1 << (4 + r)

    def execute(self, r):
        ring = self.rings[r]
        ring["state"] = RING_RUNNING
        entry_address = ring["base"] + 32 * ring["tail"]
        ring["tail"] = (ring["tail"] + 1) % (1 << ring["size"])
        if overlaps(self.read_errors, entry_address, 32):
            self.fault(r, FAULT_FETCH, entry_address, entry_address)
            return
        entry = cn_desc.bytes_to_words(self.dram.read(entry_address, 32))
        kind = entry[0] & 15
        if kind == 1:
            descriptor = entry[1] | (entry[2] & 0xFF) << 32
            code, address = self.run_layer(descriptor)
            if code:
                self.fault(r, code, descriptor, address)
                return
            self.layers_done += 1
        elif kind != 0:
            self.fault(r, FAULT_DESC_INVALID, entry_address)
            return
        if entry[0] >> 8 & 1:
            self.irq_status |= 1 << r
        if ring["head"] == ring["tail"]:
            ring["state"] = RING_IDLE

    def run_layer(self, address):
        for half in range(2):
            if overlaps(self.read_errors, address + 256 * half, 256):
                return FAULT_FETCH, address + 256 * half
        d = cn_desc.unpack(cn_desc.bytes_to_words(self.dram.read(address, 512)))
        code = check_descriptor(d)
        if code:
            return code, 0
        self.tile_limit[1] = self.tile_limit[0]
        self.watchdog[1] = self.watchdog[0]
        layer = LayerRun(d, self.dram, self.read_errors, self.write_errors)
        try:
            layer.run()
        except LayerFault as fault:
            return fault.code, fault.address
        finally:
            self.tiles_done += layer.tiles
            if self.tile_limit[1]:
                overruns = sum(c > self.tile_limit[1] for c in layer.tile_cycles)
                self.tile_overruns += overruns
                if overruns:
                    self.irq_status |= 1 << 8
            self.bytes_read += 32 * len(layer.read_blocks)
            self.load_blocks.update(layer.read_blocks)
        return 0, 0


def run_descriptor(words, dram):
    """Runs one descriptor on a DRAM image, returning the layer run for statistics."""
    d = cn_desc.unpack(words)
    code = check_descriptor(d)
    if code:
        raise LayerFault(code)
    layer = LayerRun(d, dram)
    layer.run()
    return layer


def run_preempted(words, dram, stops, seed=0, replay=True):
    """Runs one descriptor on a DRAM image, preempted before each tile of stops (ascending) and resumed there.

    Each part ends at the tile boundary before its stop. The layers of the
    higher rings then overwrite the global buffer, which is filled with
    random bytes, the psum save rows are restored, and the resume runs the
    prologue again and continues at the stop (Preemption, Resume).
    replay=False leaves out the tile that a layer pooling across row tiles
    computes again, to show that it matters. Returns the layer runs.
    """
    d = cn_desc.unpack(words)
    code = check_descriptor(d)
    if code:
        raise LayerFault(code)
    rng = np.random.default_rng(seed)
    runs = []
    bounds = [0] + list(stops) + [None]
    for start, stop in zip(bounds, bounds[1:]):
        layer = LayerRun(d, dram)
        if runs:
            layer.glb[:] = rng.integers(0, 256, GLB_BYTES, dtype=np.uint8)
            if d.psum_write.enable:
                # the save rows of every node, both banks, saved and restored (Save area)
                rows = int(np.prod(d.psum_write.counts))
                for node in layer.nodes:
                    for bank in range(2):
                        at = (node << 16) + (bank << 15) + d.psum_write.base * 16
                        layer.glb[at:at + rows * 16] = runs[-1].glb[at:at + rows * 16]
        if not replay:
            layer.replay_tile = lambda first: None
        layer.run(start, stop)
        runs.append(layer)
    return runs
