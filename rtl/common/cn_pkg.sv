// Shared widths, encodings and descriptor layout of Cenote-NPU.
package cn_pkg;

  // ==========================================================================
  // INSTANCE SIZES
  // ==========================================================================
  localparam int unsigned MAX_NODES = 8;  // mesh routing tables hold eight entries
  localparam int unsigned NODE_ID_W = 3;
  localparam int unsigned PES_PER_CLUSTER = 16;
  localparam int unsigned LANES = 8;
  localparam int unsigned NUM_RINGS = 4;
  localparam int unsigned RING_ID_W = 2;
  localparam int unsigned NUM_SEMS = 16;

  // ==========================================================================
  // AXI PORTS
  // ==========================================================================
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_BEAT_BYTES = 32;
  localparam int unsigned AXI_MAX_BEATS = 8;
  localparam int unsigned AXI_LOAD_SLOTS = 62;  // ARID 0-61
  localparam logic [AXI_ID_W-1:0] AXI_FETCH_ID0 = 6'd62;
  localparam logic [AXI_ID_W-1:0] AXI_FETCH_ID1 = 6'd63;
  localparam logic [AXI_ID_W-1:0] AXI_WRITE_ID = 6'd0;
  localparam int unsigned AXI_MAX_WRITES = 64;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;

  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;

  // ==========================================================================
  // GLOBAL BUFFER
  // ==========================================================================
  localparam int unsigned GLB_ROW_BITS = 128;
  localparam int unsigned GLB_ROW_BYTES = 16;
  localparam int unsigned GLB_LANES = 4;  // 32-bit lanes, one SECDED word each
  localparam int unsigned GLB_BANK_ROWS = 2048;
  localparam int unsigned GLB_ROW_W = 11;  // row within a bank
  localparam int unsigned GLB_LOCAL_W = 12;  // bank and row within a node
  localparam int unsigned GLB_GROW_W = 15;  // node, bank and row
  localparam int unsigned GLB_BANK_BIT = 11;  // in a local or global row address
  localparam int unsigned GLB_RD_LATENCY = 2;  // grant to read data
  localparam int unsigned ECC_CODE_W = 39;

  // compute-side requesters of a node, in bank priority order
  localparam int unsigned GLB_REQ_WSRC0 = 0;
  localparam int unsigned GLB_REQ_WSRC1 = 1;
  localparam int unsigned GLB_REQ_ISRC0 = 2;
  localparam int unsigned GLB_REQ_ISRC1 = 3;
  localparam int unsigned GLB_REQ_PSUM_RD = 4;
  localparam int unsigned GLB_REQ_PSUM_WR = 5;
  localparam int unsigned GLB_REQ_PPU_PARAM = 6;
  localparam int unsigned GLB_REQ_PPU_OUT = 7;
  localparam int unsigned GLB_COMPUTE_PORTS = 8;

  // ==========================================================================
  // NETWORKS
  // ==========================================================================
  localparam int unsigned NOC_ENTRY_W = 64;
  localparam int unsigned NOC_WORD_W = 128;
  localparam int unsigned NOC_ID_W = 4;
  localparam logic [NOC_ID_W-1:0] NOC_ID_ANY = 4'hF;  // PE ID that matches every tag
`ifdef CN_NOC_BUF_DEPTH
  localparam int unsigned NOC_BUF_DEPTH = `CN_NOC_BUF_DEPTH;
`else
  localparam int unsigned NOC_BUF_DEPTH = 16;  // every fill and psum-network buffer, and its credits
`endif
  localparam int unsigned NOC_CREDIT_W = $clog2(NOC_BUF_DEPTH + 1);
  localparam int unsigned PSUM_WORD_W = LANES * 32;

  // planes, in routing-table order
  localparam int unsigned PLANE_W0 = 0;
  localparam int unsigned PLANE_W1 = 1;
  localparam int unsigned PLANE_I0 = 2;
  localparam int unsigned PLANE_I1 = 3;
  localparam int unsigned PLANE_PSUM = 4;
  localparam int unsigned NUM_PLANES = 5;

  // router ports: inputs come from a neighbour or the local source,
  // outputs go to a neighbour or the local cluster
  localparam int unsigned DIR_N = 0;
  localparam int unsigned DIR_S = 1;
  localparam int unsigned DIR_E = 2;
  localparam int unsigned DIR_W = 3;
  localparam int unsigned DIR_L = 4;
  localparam int unsigned NUM_DIRS = 5;

  typedef enum logic [2:0] {
    SEL_NONE  = 3'd0,
    SEL_NORTH = 3'd1,
    SEL_SOUTH = 3'd2,
    SEL_EAST  = 3'd3,
    SEL_WEST  = 3'd4,
    SEL_LOCAL = 3'd5
  } cn_route_sel_e;

  // one router's selects, output DIR_N in bits [2:0] up to DIR_L in [14:12]
  typedef logic [NUM_DIRS*3-1:0] cn_router_sel_t;

  typedef struct packed {
    logic [NOC_ID_W-1:0] row;
    logic [NOC_ID_W-1:0] col;
  } cn_tag_t;

  typedef struct packed {
    cn_tag_t [1:0] tag;  // tag[e] belongs to data[64e +: 64]
    logic [NOC_WORD_W-1:0] data;
  } cn_noc_word_t;

  // ==========================================================================
  // CLUSTER AND MAC
  // ==========================================================================
  localparam int unsigned IACT_RF_DEPTH = 32;
  localparam int unsigned WGT_RF_DEPTH = 32;
  localparam int unsigned PSUM_RF_DEPTH = 16;
  localparam int unsigned DRAIN_QUEUE_DEPTH = 4;  // drain queue words per PE
  localparam int unsigned SEQ_LEVELS = 6;
  localparam int unsigned TILE_LEVELS = 4;
  localparam int unsigned NEST_LEVELS = 4;  // network sources, PPU and psum streams

  typedef enum logic [1:0] {
    MAC_INT8 = 2'd0,
    MAC_INT4W = 2'd1,
    MAC_E4M3 = 2'd2,
    MAC_E5M2 = 2'd3
  } cn_mac_mode_e;

  // final destination of drained psums; value 1 and 3 are invalid
  typedef enum logic [1:0] {
    DRAIN_PPU = 2'd0,
    DRAIN_GLB = 2'd2
  } cn_drain_dest_e;

  // ==========================================================================
  // COMMAND PROCESSOR
  // ==========================================================================
  typedef enum logic [2:0] {
    RING_IDLE      = 3'd0,
    RING_RUNNING   = 3'd1,
    RING_WAITING   = 3'd2,
    RING_PREEMPTED = 3'd3,
    RING_FAULTED   = 3'd4,
    RING_YIELDING  = 3'd5   // gave way, its stores and save wait for B responses
  } cn_ring_state_e;

  typedef enum logic [3:0] {
    ENTRY_NOP    = 4'd0,
    ENTRY_LAYER  = 4'd1,
    ENTRY_SIGNAL = 4'd2,
    ENTRY_WAIT   = 4'd3,
    ENTRY_FENCE  = 4'd4
  } cn_entry_type_e;

  typedef enum logic [7:0] {
    FAULT_NONE = 8'd0,
    FAULT_FETCH = 8'd1,
    FAULT_DESC_INVALID = 8'd2,
    FAULT_ROUTE_CONFLICT = 8'd3,
    FAULT_LOAD_ERROR = 8'd4,
    FAULT_STORE_ERROR = 8'd5,
    FAULT_ECC = 8'd6,
    FAULT_WATCHDOG = 8'd7,
    FAULT_INPUT_TIMEOUT = 8'd8,
    FAULT_SEMAPHORE = 8'd9,
    FAULT_DISCARD_ERROR = 8'd10,
    FAULT_TILE_ABORTED = 8'd11
  } cn_fault_e;

  localparam int unsigned RING_MAX_LOG2 = 12;
  localparam int unsigned RING_IDX_W = 12;

  // ==========================================================================
  // LAYER DESCRIPTOR
  // ==========================================================================
  // The descriptor is 128 little-endian 32-bit words (512 bytes). Word
  // indices below are also the addresses of the configuration bus.
  localparam int unsigned DESC_WORDS = 128;
  localparam int unsigned DESC_BYTES = 512;
  localparam logic [7:0] DESC_VERSION = 8'd1;

  localparam int unsigned DW_HEADER = 0;  // version, PE enable mask
  localparam int unsigned DW_FLAGS = 1;
  localparam int unsigned DW_TILES = 2;
  localparam int unsigned DW_ROUTE = 3;  // five words, one per plane
  localparam int unsigned DW_LOAD_W = 8;  // load stream 0, weights
  localparam int unsigned DW_LOAD_I = 24;  // load stream 1, input activations
  localparam int unsigned DW_LOAD_P = 40;  // load stream 2, PPU parameters
  localparam int unsigned DW_STORE = 56;  // store stream
  localparam int unsigned DW_CLUSTER = 72;  // 22 words
  localparam int unsigned DW_SRC = 94;  // four network sources, 5 words each
  localparam int unsigned DW_PSUM_RD = 114;
  localparam int unsigned DW_PSUM_WR = 118;
  localparam int unsigned DW_PPU = 122;  // 6 words
  localparam int unsigned STREAM_WORDS = 16;
  localparam int unsigned SRC_WORDS = 5;
  localparam int unsigned NEST_WORDS = 4;
  localparam int unsigned PPU_WORDS = 6;

  // derived router selects follow the descriptor on the configuration bus
  localparam int unsigned CFG_ROUTER_BASE = 128;  // + plane * 8 + node
  localparam int unsigned CFG_WORDS = CFG_ROUTER_BASE + NUM_PLANES * MAX_NODES;
  localparam int unsigned CFG_ADDR_W = 8;

  // Reserved descriptor bits are not decoded, so the decoders leave some input bits unread.
  /* verilator lint_off UNUSEDSIGNAL */
  // ---- header fields --------------------------------------------------------
  typedef struct packed {
    cn_mac_mode_e mac_mode;
    logic elementwise;
    logic pool_enable;
    logic [MAX_NODES-1:0] node_mask;
    logic [TILE_LEVELS-1:0] tile_reduce_mask;
    logic [2:0] group_log2;
    cn_drain_dest_e drain_dest;
    logic psum_in_glb;
  } cn_layer_flags_t;

  function automatic cn_layer_flags_t decode_flags(input logic [31:0] w);
    cn_layer_flags_t f;
    f.mac_mode = cn_mac_mode_e'(w[1:0]);
    f.elementwise = w[2];
    f.pool_enable = w[3];
    f.node_mask = w[15:8];
    f.tile_reduce_mask = w[19:16];
    f.group_log2 = w[22:20];
    f.drain_dest = cn_drain_dest_e'(w[25:24]);
    f.psum_in_glb = w[27];
    return f;
  endfunction

  // ---- DMA stream ----------------------------------------------------------
  typedef struct packed {
    logic enable;
    logic static_region;
    logic streaming;
    logic slice;  // level 3 innermost, one run per element
    logic [2:0] short_rows;  // store count2 of the short tile, 0 for none
    logic short_level3;  // the short tile is on level 3, else level 2
    logic [3:0] elem_pad;  // load element pad bytes, the same bits as the two store fields above
    logic [7:0] pad_value;  // or a store's short-tile index
    logic [15:0] elem_bytes;
    logic [AXI_ADDR_W-1:0] dram_base;
    logic [GLB_GROW_W-1:0] glb_base;
    logic [15:0] count1;
    logic [15:0] count2;
    logic [15:0] count3;
    logic signed [15:0] glb_stride2;
    logic signed [15:0] glb_stride3;
    logic signed [31:0] stride1;
    logic signed [31:0] stride2;
    logic signed [31:0] stride3;
    logic signed [15:0] origin1;
    logic [15:0] extent1;
    logic signed [15:0] origin2;
    logic [15:0] extent2;
    logic signed [7:0] coord2_stride3;  // coordinate 2 step of i3, slice = 0 only
    logic signed [TILE_LEVELS-1:0][7:0] tile_coord1;
    logic signed [TILE_LEVELS-1:0][7:0] tile_coord2;
    logic signed [TILE_LEVELS-1:0][31:0] tile_stride;
    logic [AXI_ADDR_W-1:0] limit;  // loads read no byte at or above it, 0 for none
  } cn_stream_cfg_t;

  // The outermost tile level's DRAM stride is held in 256-byte units so that
  // a stream fits in sixteen words.
  function automatic cn_stream_cfg_t decode_stream(input logic [STREAM_WORDS-1:0][31:0] w);
    cn_stream_cfg_t s;
    s.enable = w[0][0];
    s.static_region = w[0][1];
    s.streaming = w[0][2];
    s.slice = w[0][3];
    s.short_rows = w[0][6:4];
    s.short_level3 = w[0][7];
    s.elem_pad = w[0][7:4];
    s.pad_value = w[0][15:8];
    s.elem_bytes = w[0][31:16];
    s.dram_base = {w[2][7:0], w[1]};
    s.glb_base = w[2][8+:GLB_GROW_W];
    s.coord2_stride3 = w[2][31:24];
    s.limit = '0;
    s.count1 = w[3][15:0];
    s.count2 = w[3][31:16];
    s.count3 = w[4][15:0];
    s.glb_stride2 = w[4][31:16];
    s.glb_stride3 = w[5][15:0];
    s.stride1 = w[6];
    s.stride2 = w[7];
    s.stride3 = w[8];
    s.origin1 = w[9][15:0];
    s.extent1 = w[9][31:16];
    s.origin2 = w[10][15:0];
    s.extent2 = w[10][31:16];
    for (int l = 0; l < TILE_LEVELS; l++) begin
      s.tile_coord1[l] = w[11][8*l+:8];
      s.tile_coord2[l] = w[12][8*l+:8];
    end
    s.tile_stride[0] = w[13];
    s.tile_stride[1] = w[14];
    s.tile_stride[2] = w[15];
    s.tile_stride[3] = {{8{w[5][31]}}, w[5][31:16], 8'h00};
    return s;
  endfunction

  // ---- cluster sequencer -----------------------------------------------------
  typedef struct packed {
    logic [7:0] count_m1;  // iterations minus one
    logic signed [7:0] iact_stride;  // bytes
    logic signed [7:0] wgt_stride;  // entries
    logic signed [7:0] psum_stride;  // entries
    logic [5:0] iact_release;  // entries, per completed iteration
    logic [5:0] wgt_release;
    logic reduce;
  } cn_seq_level_t;

  typedef struct packed {
    logic [PES_PER_CLUSTER-1:0] iact_plane;  // 1 binds the PE to plane 1
    logic [PES_PER_CLUSTER-1:0] wgt_plane;
    logic [PES_PER_CLUSTER-1:0][NOC_ID_W-1:0] iact_row_id;
    logic [PES_PER_CLUSTER-1:0][NOC_ID_W-1:0] iact_col_id;
    logic [PES_PER_CLUSTER-1:0][NOC_ID_W-1:0] wgt_row_id;
    logic [PES_PER_CLUSTER-1:0][NOC_ID_W-1:0] wgt_col_id;
    cn_seq_level_t [SEQ_LEVELS-1:0] level;  // level 0 is outermost
  } cn_cluster_cfg_t;

  localparam int unsigned CLUSTER_WORDS = 2 + 8 + 2 * SEQ_LEVELS;

  function automatic cn_cluster_cfg_t decode_cluster(input logic [CLUSTER_WORDS-1:0][31:0] w);
    cn_cluster_cfg_t c;
    c.iact_plane = w[0][15:0];
    c.wgt_plane = w[0][31:16];
    // w[1] reserved
    for (int p = 0; p < PES_PER_CLUSTER; p++) begin
      c.iact_row_id[p] = w[2+p/2][16*(p%2)+0+:4];
      c.iact_col_id[p] = w[2+p/2][16*(p%2)+4+:4];
      c.wgt_row_id[p] = w[2+p/2][16*(p%2)+8+:4];
      c.wgt_col_id[p] = w[2+p/2][16*(p%2)+12+:4];
    end
    for (int l = 0; l < SEQ_LEVELS; l++) begin
      c.level[l].count_m1 = w[10+2*l][7:0];
      c.level[l].iact_stride = w[10+2*l][15:8];
      c.level[l].wgt_stride = w[10+2*l][23:16];
      c.level[l].psum_stride = w[10+2*l][31:24];
      c.level[l].iact_release = w[11+2*l][5:0];
      c.level[l].wgt_release = w[11+2*l][13:8];
      c.level[l].reduce = w[11+2*l][16];
    end
    return c;
  endfunction

  // ---- network source --------------------------------------------------------
  typedef struct packed {
    logic enable;
    logic streaming;
    logic resident;  // base steps by one walk per rank
    logic [GLB_LOCAL_W-1:0] base;  // local row address
    cn_tag_t tag_base;
    cn_tag_t tag_entry1;  // added to the tag of the second entry
    logic [NEST_LEVELS-1:0][7:0] count_m1;  // level 0 is outermost
    logic signed [NEST_LEVELS-1:0][15:0] stride;  // rows
    logic [NEST_LEVELS-1:0][NOC_ID_W-1:0] tag_row_step;
    logic [NEST_LEVELS-1:0][NOC_ID_W-1:0] tag_col_step;
  } cn_src_cfg_t;

  function automatic cn_src_cfg_t decode_src(input logic [SRC_WORDS-1:0][31:0] w);
    cn_src_cfg_t s;
    s.base = w[0][11:0];
    s.streaming = w[0][12];
    s.resident = w[0][13];
    s.enable = w[0][15];
    s.tag_base.row = w[0][19:16];
    s.tag_base.col = w[0][23:20];
    s.tag_entry1.row = w[0][27:24];
    s.tag_entry1.col = w[0][31:28];
    for (int l = 0; l < NEST_LEVELS; l++) begin
      s.count_m1[l] = w[1][8*l+:8];
      s.stride[l] = w[2+l/2][16*(l%2)+:16];
      s.tag_row_step[l] = w[4][4*l+:4];
      s.tag_col_step[l] = w[4][16+4*l+:4];
    end
    return s;
  endfunction

  // ---- psum reader and writer ------------------------------------------------
  // A psum word at row r of the psum region is lanes 0-3 at row r of bank 0
  // and lanes 4-7 at row r of bank 1.
  typedef struct packed {
    logic enable;
    logic [GLB_ROW_W-1:0] base;  // row index
    logic [NEST_LEVELS-1:0][7:0] count_m1;  // level 0 is outermost
    logic signed [NEST_LEVELS-1:0][15:0] stride;  // rows
  } cn_nest_cfg_t;

  function automatic cn_nest_cfg_t decode_nest(input logic [NEST_WORDS-1:0][31:0] w);
    cn_nest_cfg_t n;
    n.base = w[0][10:0];
    n.enable = w[0][15];
    for (int l = 0; l < NEST_LEVELS; l++) begin
      n.count_m1[l] = w[1][8*l+:8];
      n.stride[l] = w[2+l/2][16*(l%2)+:16];
    end
    return n;
  endfunction

  // ---- post-processor --------------------------------------------------------
  typedef struct packed {
    logic enable;
    logic out_streaming;
    logic [12:0] out_base;  // 8-byte unit: bank, row, half
    logic [NEST_LEVELS-1:0][7:0] count_m1;
    logic signed [NEST_LEVELS-1:0][15:0] out_stride;  // 8-byte units
    logic [5:0] chan_base;
    logic signed [NEST_LEVELS-1:0][5:0] chan_step;
    logic [GLB_LOCAL_W-1:0] param_base;  // local row
    logic param_streaming;
    logic [6:0] param_channels;  // 0 to 64
    logic signed [7:0] zero_point;
    logic signed [7:0] clamp_min;
    logic signed [7:0] clamp_max;
  } cn_ppu_cfg_t;

  function automatic cn_ppu_cfg_t decode_ppu(input logic [PPU_WORDS-1:0][31:0] w);
    cn_ppu_cfg_t p;
    p.out_base = w[0][12:0];
    p.out_streaming = w[0][13];
    p.enable = w[0][15];
    p.zero_point = w[0][23:16];
    p.clamp_min = w[0][31:24];
    for (int l = 0; l < NEST_LEVELS; l++) begin
      p.count_m1[l] = w[1][8*l+:8];
      p.out_stride[l] = w[2+l/2][16*(l%2)+:16];
      p.chan_step[l] = w[4][6+6*l+:6];
    end
    p.chan_base = w[4][5:0];
    p.param_base = w[5][11:0];
    p.param_streaming = w[5][12];
    p.param_channels = w[5][22:16];
    p.clamp_max = w[5][31:24];
    return p;
  endfunction

  // Clamp bounds in the wrong order. FP8 bounds compare by value, with -0 equal
  // to +0, and a NaN bound is never out of order.
  function automatic logic clamp_inverted(input logic [7:0] low, input logic [7:0] high, input cn_mac_mode_e mode);
    logic is_e5m2;
    logic low_nan;
    logic high_nan;
    logic signed [8:0] low_key;
    logic signed [8:0] high_key;
    if (!mode[1]) return $signed(low) > $signed(high);
    is_e5m2 = mode == MAC_E5M2;
    low_nan = is_e5m2 ? low[6:2] == 5'h1F && low[1:0] != '0 : low[6:0] == 7'h7F;
    high_nan = is_e5m2 ? high[6:2] == 5'h1F && high[1:0] != '0 : high[6:0] == 7'h7F;
    low_key = low[7] ? -$signed({2'b00, low[6:0]}) : $signed({2'b00, low[6:0]});
    high_key = high[7] ? -$signed({2'b00, high[6:0]}) : $signed({2'b00, high[6:0]});
    return !low_nan && !high_nan && low_key > high_key;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
