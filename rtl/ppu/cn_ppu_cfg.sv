// Shadow and active post-processor configuration taken from the configuration bus.
module cn_ppu_cfg
  import cn_pkg::*;
  import cn_ppu_pkg::*;
#(
    parameter int unsigned NODE = 0
) (
    input  logic           clk,
    input  logic           rst_n,
           cn_cfg_if.unit  cfg,
    output cn_ppu_active_t active
);

  localparam int unsigned DW_PSUM_ROUTE = DW_ROUTE + PLANE_PSUM;

  // ==========================================================================
  // SHADOW WORDS
  // ==========================================================================
  // Reserved and foreign fields of these words are captured but never decoded.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] header_word;
  logic [31:0] flags_word;
  logic [31:0] pool_word;
  logic [31:0] extent_word;
  logic [31:0] tiles_word;
  logic [31:0] psum_route_word;
  logic [PPU_WORDS-1:0][31:0] ppu_words;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CFG_ADDR_W-1:0] ppu_word_index;

  assign ppu_word_index = cfg.addr - CFG_ADDR_W'(DW_PPU);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      header_word <= '0;
      flags_word <= '0;
      pool_word <= '0;
      extent_word <= '0;
      tiles_word <= '0;
      psum_route_word <= '0;
      ppu_words <= '0;
    end else if (cfg.valid) begin
      if (cfg.addr == CFG_ADDR_W'(DW_HEADER)) header_word <= cfg.data;
      if (cfg.addr == CFG_ADDR_W'(DW_FLAGS)) flags_word <= cfg.data;
      if (cfg.addr == CFG_ADDR_W'(DW_POOL)) pool_word <= cfg.data;
      if (cfg.addr == CFG_ADDR_W'(DW_POOL_EXTENT)) extent_word <= cfg.data;
      if (cfg.addr == CFG_ADDR_W'(DW_TILES)) tiles_word <= cfg.data;
      if (cfg.addr == CFG_ADDR_W'(DW_PSUM_ROUTE)) psum_route_word <= cfg.data;
      if (cfg.addr >= CFG_ADDR_W'(DW_PPU) && cfg.addr < CFG_ADDR_W'(DW_PPU + PPU_WORDS)) begin
        ppu_words[ppu_word_index] <= cfg.data;
      end
    end
  end

  // ==========================================================================
  // DECODE
  // ==========================================================================
  // Only the node mask, the drain destination and the MAC mode of the flags are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  cn_layer_flags_t flags;
  /* verilator lint_on UNUSEDSIGNAL */
  cn_ppu_cfg_t     ppu;
  logic            psum_source;
  cn_ppu_active_t  decoded;

  assign flags = decode_flags(flags_word);
  assign ppu   = decode_ppu(ppu_words);

  always_comb begin
    psum_source = 1'b0;
    for (int d = 0; d < MAX_NODES; d++) begin
      if (psum_route_word[4*d+3] && psum_route_word[4*d+:NODE_ID_W] == NODE_ID_W'(NODE))
        psum_source = 1'b1;
    end
  end

  // NEST COMPACTION
  always_comb begin
    int position;
    decoded.nest = '0;
    position = NEST_LEVELS - 1;
    for (int l = NEST_LEVELS - 1; l >= 0; l--) begin
      if (ppu.count_m1[l] != '0) begin
        decoded.nest.count_m1[position] = ppu.count_m1[l];
        decoded.nest.addr_stride[position] = OUT_ADDR_W'(ppu.out_stride[l]);
        decoded.nest.chan_stride[position] = ppu.chan_step[l];
        position = position - 1;
      end
    end
    decoded.nest.inner_penult = decoded.nest.count_m1[NEST_LEVELS-1] - 1'b1;
    for (int l = 0; l < NEST_LEVELS; l++) begin
      decoded.nest.addr_stride_next[l] = decoded.nest.addr_stride[l] + decoded.nest.addr_stride[NEST_LEVELS-1];
      decoded.nest.chan_stride_next[l] = decoded.nest.chan_stride[l] + decoded.nest.chan_stride[NEST_LEVELS-1];
    end
  end

  // TILE FIELDS
  always_comb begin
    decoded.tile_enable = ppu.enable && flags.node_mask[NODE] && flags.drain_dest == DRAIN_PPU && !psum_source;
    decoded.out_streaming = ppu.out_streaming;
    decoded.out_base = ppu.out_base;
    decoded.chan_base = ppu.chan_base;
    decoded.param_base = ppu.param_base;
    decoded.param_streaming = ppu.param_streaming;
    decoded.param_channels = ppu.param_channels;
    decoded.zero_point = ppu.zero_point;
    decoded.clamp_min = ppu.clamp_min;
    decoded.clamp_max = ppu.clamp_max;
    decoded.float_mode = flags.mac_mode == MAC_E4M3 || flags.mac_mode == MAC_E5M2;
    decoded.e5m2 = flags.mac_mode == MAC_E5M2;
    decoded.float_clamp_min = fp8_value(ppu.clamp_min, decoded.e5m2);
    decoded.float_clamp_max = fp8_value(ppu.clamp_max, decoded.e5m2);
  end

  // POOLING
  logic [OUT_ADDR_W-1:0] groups;
  logic [OUT_ADDR_W-1:0] pitch;  // units of one pixel
  logic [OUT_ADDR_W-1:0] row_stride;
  logic [OUT_ADDR_W-1:0] block_units;
  logic [           1:0] stride;
  logic [           8:0] level0_tiles;
  logic [           8:0] level1_tiles;
  logic [          17:0] row_ranks;

  assign groups = OUT_ADDR_W'(header_word[10:8]) + 1'b1;
  assign pitch = header_word[11] ? groups << 1 : groups;
  assign row_stride = (OUT_ADDR_W'(pool_word[7:0]) + 1'b1) * pitch;
  assign block_units = (OUT_ADDR_W'(pool_word[15:8]) + 1'b1) * row_stride;
  assign stride = {flags_word[26], flags_word[6]} + 1'b1;

  // The pass runs at the last tile of a reduction, so with channel tiles on
  // level 0 a row tile's pass sees rank count0 - 1 + count0 * t1.
  assign level0_tiles = 9'(tiles_word[7:0]) + 1'b1;
  assign level1_tiles = 9'(tiles_word[15:8]) + 1'b1;
  assign row_ranks = level0_tiles * level1_tiles;

  always_comb begin
    decoded.pool.enable = flags_word[3];
    decoded.pool.average = flags_word[4];
    decoded.pool.window3 = flags_word[5];
    decoded.pool.stride = stride;
    decoded.pool.count_pad = flags_word[7];
    decoded.pool.pad_top = flags_word[29:28];
    decoded.pool.pad_left = flags_word[31:30];
    decoded.pool.in_height_m1 = pool_word[15:8];
    decoded.pool.out_width_m1 = pool_word[23:16];
    decoded.pool.out_height_m1 = pool_word[31:24];
    decoded.pool.valid_width_m1 = pool_word[7:0] - extent_word[23:16];
    decoded.pool.valid_height_m1 = pool_word[15:8] - extent_word[31:24];
    decoded.pool.groups_m1 = header_word[10:8];
    decoded.pool.sparse = header_word[11];
    decoded.pool.across = flags_word[23];
    decoded.pool.skip_first = flags_word[23] ? header_word[13:12] : 2'd0;
    decoded.pool.extra_last = flags_word[23] ? header_word[15:14] : 2'd0;
    decoded.pool.first_rank = tiles_word[7:0];
    decoded.pool.last_rank = 8'(row_ranks - 1'b1);
    decoded.pool.pitch = pitch;
    decoded.pool.row_stride = row_stride;
    decoded.pool.first_addr = ppu.out_base - OUT_ADDR_W'(flags_word[29:28]) * row_stride
        - OUT_ADDR_W'(flags_word[31:30]) * pitch;
    decoded.pool.pool_base = ppu.out_base + block_units;
    decoded.pool.column_step = OUT_ADDR_W'(stride) * pitch;
    decoded.pool.line_step = OUT_ADDR_W'(stride) * row_stride;
    decoded.pool.block_units = block_units;
    decoded.pool.pool_line = (OUT_ADDR_W'(pool_word[23:16]) + 1'b1) * pitch;
    decoded.pool.float_mode = decoded.float_mode;
    decoded.pool.e5m2 = decoded.e5m2;
    decoded.pool.zero_point = ppu.zero_point;
  end

  // ==========================================================================
  // ACTIVE COPY
  // ==========================================================================
  // A bus write in the commit cycle lands in the shadow only, so the commit takes the old value.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
    end else if (cfg.commit_compute) begin
      active <= decoded;
    end
  end

endmodule
