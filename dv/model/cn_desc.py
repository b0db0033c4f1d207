from dataclasses import dataclass, field


DESC_WORDS = 128
DESC_VERSION = 1
TILE_LEVELS = 4
NEST_LEVELS = 4
SEQ_LEVELS = 6
PES = 16
NODES = 8

# word offsets
W_LOAD_WEIGHT = 8
W_LOAD_IACT = 24
W_LOAD_PARAM = 40
W_STORE = 56
W_CLUSTER = 72
W_SOURCE = 94
W_PSUM_READ = 114
W_PSUM_WRITE = 118
W_PPU = 122

# planes in routing-table order
PLANE_WEIGHT0 = 0
PLANE_WEIGHT1 = 1
PLANE_IACT0 = 2
PLANE_IACT1 = 3
PLANE_PSUM = 4

DRAIN_PPU = 0
DRAIN_GLB = 2


# BIT HELPERS

def field_bits(value, width, signed=False):
    if signed:
        if not -(1 << (width - 1)) <= value < (1 << (width - 1)):
            raise ValueError(f"{value} does not fit a signed {width}-bit field")
    elif not 0 <= value < (1 << width):
        raise ValueError(f"{value} does not fit an unsigned {width}-bit field")
    return value & ((1 << width) - 1)


def get_bits(word, low, width, signed=False):
    value = (word >> low) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


# FIELD RECORDS

@dataclass
class Stream:
    enable: bool = False
    static: bool = False
    streaming: bool = False
    slice: bool = False           # level 3 innermost, for channel slices of one pixel
    pad_value: int = 0
    elem_bytes: int = 1
    elem_pad: int = 0             # load: pad bytes that end every element, 0 to 15
    dram_base: int = 0
    glb_base: int = 0             # global row: node, bank, row
    count1: int = 1
    count2: int = 1
    count3: int = 1
    glb_stride2: int = 0
    glb_stride3: int = 0
    stride1: int = 0
    stride2: int = 0
    stride3: int = 0
    origin1: int = 0
    extent1: int = 0
    origin2: int = 0
    extent2: int = 0
    coord2_stride3: int = 0       # coordinate 2 step of i3, slice = 0 only
    coord1: list = field(default_factory=lambda: [0] * TILE_LEVELS)
    coord2: list = field(default_factory=lambda: [0] * TILE_LEVELS)
    tile_stride: list = field(default_factory=lambda: [0] * TILE_LEVELS)
    limit: int = 0                # load streams read no byte at or above it, 0 for none
    short_rows: int = 0           # store count2 of its short tile, 0 for none
    short_level: int = 2          # tile level of the short tile, 2 or 3
    short_index: int = 0          # index of the short tile on that level


@dataclass
class Source:
    enable: bool = False
    streaming: bool = False
    resident: bool = False        # base steps by the walk's words per reduction tile
    base: int = 0                 # local row: bank, row
    tag_row: int = 0
    tag_col: int = 0
    entry1_row: int = 0
    entry1_col: int = 0
    counts: list = field(default_factory=lambda: [1] * NEST_LEVELS)
    strides: list = field(default_factory=lambda: [0] * NEST_LEVELS)
    row_steps: list = field(default_factory=lambda: [0] * NEST_LEVELS)
    col_steps: list = field(default_factory=lambda: [0] * NEST_LEVELS)


@dataclass
class Nest:
    enable: bool = False
    base: int = 0                 # row within each bank
    counts: list = field(default_factory=lambda: [1] * NEST_LEVELS)
    strides: list = field(default_factory=lambda: [0] * NEST_LEVELS)


@dataclass
class SeqLevel:
    count: int = 1
    iact_stride: int = 0
    weight_stride: int = 0
    psum_stride: int = 0
    iact_release: int = 0
    weight_release: int = 0
    reduce: bool = False


@dataclass
class PeIds:
    iact_row: int = 15
    iact_col: int = 15
    weight_row: int = 15
    weight_col: int = 15


@dataclass
class Ppu:
    enable: bool = False
    out_base: int = 0             # 8-byte unit: bank, row, half
    out_streaming: bool = False
    zero_point: int = 0
    clamp_min: int = -128
    clamp_max: int = 127
    counts: list = field(default_factory=lambda: [1] * NEST_LEVELS)
    out_strides: list = field(default_factory=lambda: [0] * NEST_LEVELS)
    chan_base: int = 0
    chan_steps: list = field(default_factory=lambda: [0] * NEST_LEVELS)
    param_base: int = 0
    param_streaming: bool = False
    param_channels: int = 0


@dataclass
class Pool:
    average: bool = False
    window: int = 2               # 2 or 3
    stride: int = 1               # 1 to 3
    count_padded: bool = False
    top: int = 0
    left: int = 0
    groups: int = 1               # channel groups of eight per pixel
    sparse: bool = False          # a pixel spans 2 * groups units
    cross: bool = False           # windows cross the row tiles of tile level 1
    skip_first: int = 0           # pooled rows left out at the first row tile
    extra_last: int = 0           # pooled rows added at the last row tile
    in_width: int = 1
    in_height: int = 1
    out_width: int = 1
    out_height: int = 1
    cut_columns: int = 0          # block columns past the valid width
    cut_rows: int = 0             # block rows past the valid height of the last row tile


@dataclass
class Descriptor:
    version: int = DESC_VERSION
    pe_mask: int = 0xFFFF
    mac_mode: int = 0
    elementwise: bool = False
    pooling: bool = False
    node_mask: int = 0x01
    tile_reduce_mask: int = 0
    group_log2: int = 0
    drain_dest: int = DRAIN_PPU
    psum_in_glb: bool = False
    tile_counts: list = field(default_factory=lambda: [1] * TILE_LEVELS)
    routes: list = field(default_factory=lambda: [[None] * NODES for _ in range(5)])
    loads: list = field(default_factory=lambda: [Stream(), Stream(), Stream()])
    store: Stream = field(default_factory=Stream)
    iact_plane: list = field(default_factory=lambda: [0] * PES)
    weight_plane: list = field(default_factory=lambda: [0] * PES)
    pe_ids: list = field(default_factory=lambda: [PeIds() for _ in range(PES)])
    levels: list = field(default_factory=lambda: [SeqLevel() for _ in range(SEQ_LEVELS)])
    sources: list = field(default_factory=lambda: [Source() for _ in range(4)])
    psum_read: Nest = field(default_factory=Nest)
    psum_write: Nest = field(default_factory=Nest)
    ppu: Ppu = field(default_factory=Ppu)
    pool: Pool = field(default_factory=Pool)

    def pack(self):
        return pack(self)


# PACKING

def pack_stream(s):
    w = [0] * 16
    w[0] = (int(s.enable) | int(s.static) << 1 | int(s.streaming) << 2 | int(s.slice) << 3
            | field_bits(s.pad_value & 0xFF, 8) << 8 | field_bits(s.elem_bytes, 16) << 16)
    # A store has no padding, so its pad byte holds the index of the short tile,
    # and the bits of its short count carry the element pad bytes of a load.
    if s.elem_pad:
        if s.short_rows:
            raise ValueError("element pad bytes are a load field and a short tile a store field")
        w[0] |= field_bits(s.elem_pad, 4) << 4
    if s.short_rows:
        if s.pad_value or s.short_level not in (2, 3):
            raise ValueError("a short tile is a store field on tile level 2 or 3")
        w[0] |= (field_bits(s.short_rows, 3) << 4 | (s.short_level - 2) << 7
                 | field_bits(s.short_index, 8) << 8)
    w[1] = s.dram_base & 0xFFFFFFFF
    w[2] = (field_bits(s.dram_base >> 32, 8) | field_bits(s.glb_base, 15) << 8
            | field_bits(s.coord2_stride3, 8, True) << 24)
    w[3] = field_bits(s.count1, 16) | field_bits(s.count2, 16) << 16
    w[4] = field_bits(s.count3, 16) | field_bits(s.glb_stride2, 16, True) << 16
    if s.tile_stride[3] % 256:
        raise ValueError("the level-3 tile stride must be a multiple of 256 bytes")
    w[5] = field_bits(s.glb_stride3, 16, True) | field_bits(s.tile_stride[3] // 256, 16, True) << 16
    w[6] = field_bits(s.stride1, 32, True)
    w[7] = field_bits(s.stride2, 32, True)
    w[8] = field_bits(s.stride3, 32, True)
    w[9] = field_bits(s.origin1, 16, True) | field_bits(s.extent1, 16) << 16
    w[10] = field_bits(s.origin2, 16, True) | field_bits(s.extent2, 16) << 16
    for level in range(TILE_LEVELS):
        w[11] |= field_bits(s.coord1[level], 8, True) << (8 * level)
        w[12] |= field_bits(s.coord2[level], 8, True) << (8 * level)
    for level in range(3):
        w[13 + level] = field_bits(s.tile_stride[level], 32, True)
    return w


def pack_nest_counts(counts):
    word = 0
    for level, count in enumerate(counts):
        word |= field_bits(count - 1, 8) << (8 * level)
    return word


def pack_nest_strides(strides):
    return [field_bits(strides[0], 16, True) | field_bits(strides[1], 16, True) << 16,
            field_bits(strides[2], 16, True) | field_bits(strides[3], 16, True) << 16]


def pack_source(s):
    w = [0] * 5
    w[0] = (field_bits(s.base, 12) | int(s.streaming) << 12 | int(s.resident) << 13 | int(s.enable) << 15
            | field_bits(s.tag_row, 4) << 16 | field_bits(s.tag_col, 4) << 20
            | field_bits(s.entry1_row, 4) << 24 | field_bits(s.entry1_col, 4) << 28)
    w[1] = pack_nest_counts(s.counts)
    w[2], w[3] = pack_nest_strides(s.strides)
    for level in range(NEST_LEVELS):
        w[4] |= field_bits(s.row_steps[level] & 15, 4) << (4 * level)
        w[4] |= field_bits(s.col_steps[level] & 15, 4) << (16 + 4 * level)
    return w


def pack_nest(n):
    w = [0] * 4
    w[0] = field_bits(n.base, 11) | int(n.enable) << 15
    w[1] = pack_nest_counts(n.counts)
    w[2], w[3] = pack_nest_strides(n.strides)
    return w


def pack_ppu(p):
    w = [0] * 6
    w[0] = (field_bits(p.out_base, 13) | int(p.out_streaming) << 13 | int(p.enable) << 15
            | field_bits(p.zero_point, 8, True) << 16 | field_bits(p.clamp_min, 8, True) << 24)
    w[1] = pack_nest_counts(p.counts)
    w[2], w[3] = pack_nest_strides(p.out_strides)
    w[4] = field_bits(p.chan_base, 6)
    for level in range(NEST_LEVELS):
        w[4] |= field_bits(p.chan_steps[level], 6, True) << (6 + 6 * level)
    w[5] = (field_bits(p.param_base, 12) | int(p.param_streaming) << 12
            | field_bits(p.param_channels, 7) << 16 | field_bits(p.clamp_max, 8, True) << 24)
    return w


def pack(d):
    w = [0] * DESC_WORDS
    w[0] = field_bits(d.version, 8) | field_bits(d.pe_mask, 16) << 16
    w[1] = (field_bits(d.mac_mode, 2) | int(d.elementwise) << 2 | int(d.pooling) << 3
            | field_bits(d.node_mask, 8) << 8 | field_bits(d.tile_reduce_mask, 4) << 16
            | field_bits(d.group_log2, 3) << 20 | field_bits(d.drain_dest, 2) << 24
            | int(d.psum_in_glb) << 27)
    for level in range(TILE_LEVELS):
        w[2] |= field_bits(d.tile_counts[level] - 1, 8) << (8 * level)
    for plane in range(5):
        for node, source in enumerate(d.routes[plane]):
            if source is not None:
                w[3 + plane] |= (8 | field_bits(source, 3)) << (4 * node)
    for index, stream in enumerate(d.loads + [d.store]):
        w[W_LOAD_WEIGHT + 16 * index:W_LOAD_WEIGHT + 16 * index + 16] = pack_stream(stream)
    # A store has no padding, so its words 9 to 12 hold the read limits of the loads.
    if any(w[W_STORE + 9:W_STORE + 13]):
        raise ValueError("the store stream's padding words hold the read limits")
    for index, stream in enumerate(d.loads):
        w[W_STORE + 9 + index] = stream.limit & 0xFFFFFFFF
        w[W_STORE + 12] |= field_bits(stream.limit >> 32, 8) << (8 * index)

    for pe in range(PES):
        w[W_CLUSTER] |= field_bits(d.iact_plane[pe], 1) << pe
        w[W_CLUSTER] |= field_bits(d.weight_plane[pe], 1) << (16 + pe)
        ids = d.pe_ids[pe]
        half = (field_bits(ids.iact_row, 4) | field_bits(ids.iact_col, 4) << 4
                | field_bits(ids.weight_row, 4) << 8 | field_bits(ids.weight_col, 4) << 12)
        w[W_CLUSTER + 2 + pe // 2] |= half << (16 * (pe % 2))
    for k, level in enumerate(d.levels):
        w[W_CLUSTER + 10 + 2 * k] = (field_bits(level.count - 1, 8) | field_bits(level.iact_stride, 8, True) << 8
                                     | field_bits(level.weight_stride, 8, True) << 16
                                     | field_bits(level.psum_stride, 8, True) << 24)
        w[W_CLUSTER + 11 + 2 * k] = (field_bits(level.iact_release, 6) | field_bits(level.weight_release, 6) << 8
                                     | int(level.reduce) << 16)

    for index, source in enumerate(d.sources):
        w[W_SOURCE + 5 * index:W_SOURCE + 5 * index + 5] = pack_source(source)
    w[W_PSUM_READ:W_PSUM_READ + 4] = pack_nest(d.psum_read)
    w[W_PSUM_WRITE:W_PSUM_WRITE + 4] = pack_nest(d.psum_write)
    w[W_PPU:W_PPU + 6] = pack_ppu(d.ppu)
    pack_pool(d.pool, w)
    return w


def pack_pool(p, w):
    w[0] |= (field_bits(p.groups - 1, 3) << 8 | int(p.sparse) << 11 | field_bits(p.skip_first, 2) << 12
             | field_bits(p.extra_last, 2) << 14)
    w[1] |= (int(p.average) << 4 | field_bits(p.window - 2, 1) << 5 | (p.stride - 1 & 1) << 6
             | int(p.count_padded) << 7 | int(p.cross) << 23 | field_bits(p.stride - 1 >> 1, 1) << 26
             | field_bits(p.top, 2) << 28 | field_bits(p.left, 2) << 30)
    w[W_PSUM_READ] |= field_bits(p.cut_columns, 8) << 16 | field_bits(p.cut_rows, 8) << 24
    w[W_CLUSTER + 1] = (field_bits(p.in_width - 1, 8) | field_bits(p.in_height - 1, 8) << 8
                        | field_bits(p.out_width - 1, 8) << 16 | field_bits(p.out_height - 1, 8) << 24)


def unpack_pool(w):
    p = Pool()
    p.groups = get_bits(w[0], 8, 3) + 1
    p.sparse = bool(w[0] >> 11 & 1)
    p.skip_first = get_bits(w[0], 12, 2)
    p.extra_last = get_bits(w[0], 14, 2)
    p.cross = bool(w[1] >> 23 & 1)
    p.average = bool(w[1] >> 4 & 1)
    p.window = get_bits(w[1], 5, 1) + 2
    p.stride = (get_bits(w[1], 26, 1) << 1 | get_bits(w[1], 6, 1)) + 1
    p.count_padded = bool(w[1] >> 7 & 1)
    p.top = get_bits(w[1], 28, 2)
    p.left = get_bits(w[1], 30, 2)
    geometry = w[W_CLUSTER + 1]
    p.in_width, p.in_height, p.out_width, p.out_height = (get_bits(geometry, 8 * k, 8) + 1 for k in range(4))
    p.cut_columns = get_bits(w[W_PSUM_READ], 16, 8)
    p.cut_rows = get_bits(w[W_PSUM_READ], 24, 8)
    return p


# DECODING

def unpack_stream(w):
    s = Stream()
    s.enable = bool(w[0] & 1)
    s.static = bool(w[0] >> 1 & 1)
    s.streaming = bool(w[0] >> 2 & 1)
    s.slice = bool(w[0] >> 3 & 1)
    s.pad_value = get_bits(w[0], 8, 8)
    s.elem_bytes = get_bits(w[0], 16, 16)
    s.short_rows = get_bits(w[0], 4, 3)
    s.elem_pad = get_bits(w[0], 4, 4)
    s.short_level = 2 + get_bits(w[0], 7, 1)
    s.dram_base = w[1] | get_bits(w[2], 0, 8) << 32
    s.glb_base = get_bits(w[2], 8, 15)
    s.coord2_stride3 = get_bits(w[2], 24, 8, True)
    s.count1 = get_bits(w[3], 0, 16)
    s.count2 = get_bits(w[3], 16, 16)
    s.count3 = get_bits(w[4], 0, 16)
    s.glb_stride2 = get_bits(w[4], 16, 16, True)
    s.glb_stride3 = get_bits(w[5], 0, 16, True)
    s.stride1 = get_bits(w[6], 0, 32, True)
    s.stride2 = get_bits(w[7], 0, 32, True)
    s.stride3 = get_bits(w[8], 0, 32, True)
    s.origin1 = get_bits(w[9], 0, 16, True)
    s.extent1 = get_bits(w[9], 16, 16)
    s.origin2 = get_bits(w[10], 0, 16, True)
    s.extent2 = get_bits(w[10], 16, 16)
    s.coord1 = [get_bits(w[11], 8 * level, 8, True) for level in range(TILE_LEVELS)]
    s.coord2 = [get_bits(w[12], 8 * level, 8, True) for level in range(TILE_LEVELS)]
    s.tile_stride = [get_bits(w[13 + level], 0, 32, True) for level in range(3)]
    s.tile_stride.append(get_bits(w[5], 16, 16, True) * 256)
    return s


def unpack_nest_fields(count_word, stride_words):
    counts = [get_bits(count_word, 8 * level, 8) + 1 for level in range(NEST_LEVELS)]
    strides = [get_bits(stride_words[level // 2], 16 * (level % 2), 16, True) for level in range(NEST_LEVELS)]
    return counts, strides


def unpack_source(w):
    s = Source()
    s.base = get_bits(w[0], 0, 12)
    s.streaming = bool(w[0] >> 12 & 1)
    s.resident = bool(w[0] >> 13 & 1)
    s.enable = bool(w[0] >> 15 & 1)
    s.tag_row = get_bits(w[0], 16, 4)
    s.tag_col = get_bits(w[0], 20, 4)
    s.entry1_row = get_bits(w[0], 24, 4)
    s.entry1_col = get_bits(w[0], 28, 4)
    s.counts, s.strides = unpack_nest_fields(w[1], w[2:4])
    s.row_steps = [get_bits(w[4], 4 * level, 4) for level in range(NEST_LEVELS)]
    s.col_steps = [get_bits(w[4], 16 + 4 * level, 4) for level in range(NEST_LEVELS)]
    return s


def unpack_nest(w):
    n = Nest()
    n.base = get_bits(w[0], 0, 11)
    n.enable = bool(w[0] >> 15 & 1)
    n.counts, n.strides = unpack_nest_fields(w[1], w[2:4])
    return n


def unpack_ppu(w):
    p = Ppu()
    p.out_base = get_bits(w[0], 0, 13)
    p.out_streaming = bool(w[0] >> 13 & 1)
    p.enable = bool(w[0] >> 15 & 1)
    p.zero_point = get_bits(w[0], 16, 8, True)
    p.clamp_min = get_bits(w[0], 24, 8, True)
    p.counts, p.out_strides = unpack_nest_fields(w[1], w[2:4])
    p.chan_base = get_bits(w[4], 0, 6)
    p.chan_steps = [get_bits(w[4], 6 + 6 * level, 6, True) for level in range(NEST_LEVELS)]
    p.param_base = get_bits(w[5], 0, 12)
    p.param_streaming = bool(w[5] >> 12 & 1)
    p.param_channels = get_bits(w[5], 16, 7)
    p.clamp_max = get_bits(w[5], 24, 8, True)
    return p


def unpack(w):
    """Decode 128 words. Invalid field values are kept for the decode checks."""
    d = Descriptor()
    d.version = get_bits(w[0], 0, 8)
    d.pe_mask = get_bits(w[0], 16, 16)
    d.mac_mode = get_bits(w[1], 0, 2)
    d.elementwise = bool(w[1] >> 2 & 1)
    d.pooling = bool(w[1] >> 3 & 1)
    d.node_mask = get_bits(w[1], 8, 8)
    d.tile_reduce_mask = get_bits(w[1], 16, 4)
    d.group_log2 = get_bits(w[1], 20, 3)
    d.drain_dest = get_bits(w[1], 24, 2)
    d.psum_in_glb = bool(w[1] >> 27 & 1)
    d.tile_counts = [get_bits(w[2], 8 * level, 8) + 1 for level in range(TILE_LEVELS)]
    d.routes = []
    for plane in range(5):
        table = []
        for node in range(NODES):
            entry = get_bits(w[3 + plane], 4 * node, 4)
            table.append(entry & 7 if entry & 8 else None)
        d.routes.append(table)
    d.loads = [unpack_stream(w[W_LOAD_WEIGHT + 16 * i:W_LOAD_WEIGHT + 16 * i + 16]) for i in range(3)]
    d.store = unpack_stream(w[W_STORE:W_STORE + 9] + [0] * 4 + w[W_STORE + 13:W_STORE + 16])
    d.store.elem_pad = 0
    if d.store.short_rows:
        d.store.short_index, d.store.pad_value = d.store.pad_value, 0
    for index, stream in enumerate(d.loads):
        stream.short_rows, stream.short_level = 0, 2
        stream.limit = w[W_STORE + 9 + index] | get_bits(w[W_STORE + 12], 8 * index, 8) << 32

    d.iact_plane = [w[W_CLUSTER] >> pe & 1 for pe in range(PES)]
    d.weight_plane = [w[W_CLUSTER] >> (16 + pe) & 1 for pe in range(PES)]
    d.pe_ids = []
    for pe in range(PES):
        half = get_bits(w[W_CLUSTER + 2 + pe // 2], 16 * (pe % 2), 16)
        d.pe_ids.append(PeIds(half & 15, half >> 4 & 15, half >> 8 & 15, half >> 12 & 15))
    d.levels = []
    for k in range(SEQ_LEVELS):
        a = w[W_CLUSTER + 10 + 2 * k]
        b = w[W_CLUSTER + 11 + 2 * k]
        d.levels.append(SeqLevel(get_bits(a, 0, 8) + 1, get_bits(a, 8, 8, True), get_bits(a, 16, 8, True),
                                 get_bits(a, 24, 8, True), get_bits(b, 0, 6), get_bits(b, 8, 6),
                                 bool(b >> 16 & 1)))
    d.sources = [unpack_source(w[W_SOURCE + 5 * i:W_SOURCE + 5 * i + 5]) for i in range(4)]
    d.psum_read = unpack_nest(w[W_PSUM_READ:W_PSUM_READ + 4])
    d.psum_write = unpack_nest(w[W_PSUM_WRITE:W_PSUM_WRITE + 4])
    d.ppu = unpack_ppu(w[W_PPU:W_PPU + 6])
    d.pool = unpack_pool(w)
    return d


def words_to_bytes(words):
    return b"".join(word.to_bytes(4, "little") for word in words)


def bytes_to_words(data):
    return [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(len(data) // 4)]
