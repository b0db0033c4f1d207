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
  logic [31:0] flags_word;
  logic [31:0] psum_route_word;
  logic [PPU_WORDS-1:0][31:0] ppu_words;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CFG_ADDR_W-1:0] ppu_word_index;

  assign ppu_word_index = cfg.addr - CFG_ADDR_W'(DW_PPU);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags_word <= '0;
      psum_route_word <= '0;
      ppu_words <= '0;
    end else if (cfg.valid) begin
      if (cfg.addr == CFG_ADDR_W'(DW_FLAGS)) flags_word <= cfg.data;
      if (cfg.addr == CFG_ADDR_W'(DW_PSUM_ROUTE)) psum_route_word <= cfg.data;
      if (cfg.addr >= CFG_ADDR_W'(DW_PPU) && cfg.addr < CFG_ADDR_W'(DW_PPU + PPU_WORDS)) begin
        ppu_words[ppu_word_index] <= cfg.data;
      end
    end
  end

  // ==========================================================================
  // DECODE
  // ==========================================================================
  // Only the node mask and the drain destination of the flags are used here.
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
      if (psum_route_word[4*d+3] && psum_route_word[4*d+:NODE_ID_W] == NODE_ID_W'(NODE)) psum_source = 1'b1;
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
