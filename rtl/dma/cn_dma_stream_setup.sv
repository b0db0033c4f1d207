// Per-job offsets, padding split and span bounds of one stream, computed in a fixed pipeline.
module cn_dma_stream_setup
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    localparam int unsigned LATENCY = 13
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  start,
    input  cn_stream_cfg_t                        cfg,         // held from start until done
    input  logic           [TILE_LEVELS-1:0][7:0] tile,
    input  logic                                  half,
    input  logic                                  pad_enable,
    input  logic           [      JOB_W-1:0]      job,
    input  logic           [  RING_ID_W-1:0]      ctx,
    output logic                                  done,
    output cn_walk_t                              walk
);

  logic [LATENCY-1:0] stage_valid;
  logic [TILE_LEVELS-1:0][7:0] tile_q;

  logic signed [TILE_LEVELS-1:0][AXI_ADDR_W-1:0] addr_product;
  logic signed [TILE_LEVELS-1:0][16:0] coord1_product;
  logic signed [TILE_LEVELS-1:0][16:0] coord2_product;
  logic signed [1:0][AXI_ADDR_W-1:0] addr_pair;
  logic signed [1:0][17:0] coord1_pair;
  logic signed [1:0][17:0] coord2_pair;
  logic signed [AXI_ADDR_W-1:0] tile_offset;
  logic signed [18:0] tile_coord1;
  logic signed [18:0] tile_coord2;
  logic [AXI_ADDR_W-1:0] base_addr;
  logic signed [19:0] coord1_start;
  logic signed [19:0] coord2_start;
  logic signed [20:0] low_raw;
  logic signed [20:0] high_raw;
  logic [15:0] low_clamped;
  logic [15:0] high_clamped;
  logic [15:0] high_elem;
  logic [15:0] lead_elems;
  logic [15:0] data_elems;
  logic [15:0] tail_elems;
  logic [31:0] lead_bytes;
  logic [31:0] data_bytes;
  logic [31:0] tail_bytes;
  logic [31:0] run_bytes;
  logic [31:0] offset_low;
  logic signed [32:0] offset_high;
  logic [AXI_ADDR_W-1:0] data_offset;
  logic [31:0] lead_m1;
  logic [31:0] tail_m1;
  logic [31:0] run_m1;
  logic [31:0] span_m1;
  logic [AXI_ADDR_W-1:0] start_addr;
  logic [AXI_ADDR_W-1:0] stop_addr;
  logic contiguous;
  logic padding;
  logic slice;
  logic [AXI_ADDR_W-1:0] limit_m1;
  logic merge;  // slices 2j and 2j + 1 as one 32-byte element
  logic [31:0] elem_bytes;
  logic short_tile;
  logic [15:0] count2;
  logic [3:0] elem_pad;
  logic [AXI_ADDR_W-1:0] dram_base_q;
  logic [15:0] count1_q;
  logic [15:0] elem_bytes_q;
  logic signed [31:0] stride1_q;
  logic signed [TILE_LEVELS-1:0][31:0] tile_stride_q;

  assign slice = cfg.slice;
  assign elem_pad = pad_enable ? cfg.elem_pad : '0;
  assign contiguous = !slice && cfg.stride1 == 32'($unsigned(cfg.elem_bytes)) && elem_pad == '0;
  assign padding = pad_enable && cfg.extent1 != '0;

  // VALID PIPE
  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[LATENCY-2:0], start};
  end
  assign done = stage_valid[LATENCY-1];

  // ARITHMETIC
  // The stages run freely on held inputs, so only the valid pipe needs a reset.
  always_ff @(posedge clk) begin
    // Two 16-byte slices side by side in DRAM go as one 32-byte run whose rows lie a slice step apart, one in
    // each node. A store reads them with one row-pair request and a load writes them in one realigner cycle.
    // Slices with element pad bytes are never merged, because each slice ends in pad bytes of its own.
    merge <= slice && elem_pad == '0 && cfg.elem_bytes == 16'd16 && cfg.stride3 == 32'sd16 && !cfg.count3[0];
    elem_bytes <= merge ? 32'd32 : 32'(cfg.elem_bytes);

    // The fields behind the multipliers and the 40-bit adders are registered, so the job selection of the store
    // engine and the stream selection of a load do not add to their paths.
    dram_base_q <= cfg.dram_base;
    count1_q <= cfg.count1;
    elem_bytes_q <= cfg.elem_bytes;
    stride1_q <= cfg.stride1;
    tile_stride_q <= cfg.tile_stride;

    // tile products, from registered copies of the job queue head and the strides
    tile_q <= tile;
    short_tile <= !pad_enable && cfg.short_rows != '0 && tile_q[cfg.short_level3 ? 3 : 2] == cfg.pad_value;
    count2 <= short_tile ? 16'(cfg.short_rows) : cfg.count2;
    for (int l = 0; l < TILE_LEVELS; l++) begin
      addr_product[l]   <= AXI_ADDR_W'($signed({1'b0, tile_q[l]}) * $signed(tile_stride_q[l]));
      coord1_product[l] <= $signed({1'b0, tile_q[l]}) * $signed(cfg.tile_coord1[l]);
      coord2_product[l] <= $signed({1'b0, tile_q[l]}) * $signed(cfg.tile_coord2[l]);
    end

    // adder tree
    for (int p = 0; p < 2; p++) begin
      addr_pair[p]   <= addr_product[2*p] + addr_product[2*p+1];
      coord1_pair[p] <= 18'($signed(coord1_product[2*p])) + 18'($signed(coord1_product[2*p+1]));
      coord2_pair[p] <= 18'($signed(coord2_product[2*p])) + 18'($signed(coord2_product[2*p+1]));
    end
    tile_offset <= addr_pair[0] + addr_pair[1];
    tile_coord1 <= 19'($signed(coord1_pair[0])) + 19'($signed(coord1_pair[1]));
    tile_coord2 <= 19'($signed(coord2_pair[0])) + 19'($signed(coord2_pair[1]));

    // origins
    base_addr <= dram_base_q + tile_offset;
    coord1_start <= 20'(cfg.origin1) + 20'(tile_coord1);
    coord2_start <= 20'(cfg.origin2) + 20'(tile_coord2);

    // padded elements of a run
    low_raw <= -21'(coord1_start);
    high_raw <= $signed({5'b0, cfg.extent1}) - 21'(coord1_start);
    if (!padding) begin
      low_clamped  <= '0;
      high_clamped <= cfg.count1;
    end else begin
      low_clamped  <= low_raw < 0 ? '0 : low_raw > $signed({5'b0, cfg.count1}) ? cfg.count1 : low_raw[15:0];
      high_clamped <= high_raw < 0 ? '0 : high_raw > $signed({5'b0, cfg.count1}) ? cfg.count1 : high_raw[15:0];
    end
    high_elem <= high_clamped > low_clamped ? high_clamped : low_clamped;
    lead_elems <= low_clamped;
    data_elems <= high_elem - lead_elems;
    tail_elems <= count1_q - high_elem;

    // byte counts
    lead_bytes <= 32'(lead_elems) * 32'(elem_bytes_q);
    data_bytes <= 32'(data_elems) * 32'(elem_bytes_q);
    tail_bytes <= 32'(tail_elems) * 32'(elem_bytes_q);
    run_bytes <= 32'(count1_q) * 32'(elem_bytes_q);
    offset_low <= 32'(lead_elems) * 32'(stride1_q[15:0]);
    offset_high <= $signed({1'b0, lead_elems}) * $signed(stride1_q[31:16]);

    // span bounds
    data_offset <= (AXI_ADDR_W'(offset_high) << 16) + AXI_ADDR_W'(offset_low);
    lead_m1 <= lead_bytes - 1'b1;
    tail_m1 <= tail_bytes - 1'b1;
    run_m1 <= (slice ? elem_bytes : run_bytes) - 1'b1;
    span_m1 <= contiguous ? data_bytes - 1'b1 : elem_bytes + ~32'(elem_pad);
    start_addr <= base_addr + (slice ? '0 : data_offset);
    stop_addr <= start_addr + AXI_ADDR_W'(span_m1);
    limit_m1 <= cfg.limit - 1'b1;
  end

  // RESULT
  always_comb begin
    walk = '0;
    walk.last = 1'b0;
    walk.job = job;
    walk.ctx = ctx;
    walk.start = start_addr;
    walk.stop = stop_addr;
    walk.row = cfg.glb_base;
    walk.row_flip = cfg.streaming && half;
    walk.coord2 = coord2_start;
    walk.coord2_stride3 = slice ? '0 : cfg.coord2_stride3;
    walk.extent2 = cfg.extent2;
    walk.pad_rows = pad_enable;
    walk.count2 = count2;
    walk.count3 = cfg.count3;
    walk.stride1 = cfg.stride1;
    walk.stride2 = cfg.stride2;
    walk.stride3 = cfg.stride3;
    walk.glb_stride2 = cfg.glb_stride2;
    walk.glb_stride3 = cfg.glb_stride3;
    walk.data_elems = data_elems;
    walk.slice = slice;
    walk.lead_elems = lead_elems;
    walk.slices = cfg.count3;
    walk.slice_row_step = cfg.glb_stride3;
    walk.contiguous = contiguous;

    // slice mode: the nest walks (i2, i1) and the walker steps through the slices of each element
    if (slice) begin
      walk.count3  = count2;
      walk.count2  = cfg.count1;
      walk.stride3 = cfg.stride2;
      walk.stride2 = cfg.stride1;
      walk.stride1 = cfg.stride3;
      if (merge) begin
        walk.stride1 = 32'd32;
        walk.slices = cfg.count3 >> 1;
        walk.slice_row_step = cfg.glb_stride3 << 1;
      end
      walk.glb_stride3 = cfg.glb_stride2;
      walk.glb_stride2 = 16'((17'(cfg.elem_bytes) + 17'd15) >> 4);
    end
    walk.has_lead = lead_elems != '0;
    walk.has_tail = tail_elems != '0;
    walk.lead_m1 = lead_m1;
    walk.tail_m1 = tail_m1;
    walk.run_m1 = run_m1;
    walk.pad_value = cfg.pad_value;
    walk.limit_on = pad_enable && cfg.limit != '0;
    walk.limit = cfg.limit;
    walk.limit_m1 = limit_m1;
    walk.span_m1 = span_m1;
    walk.elem_pad = elem_pad;
    walk.pair_step = merge ? GLB_GROW_W'(cfg.glb_stride3) : GLB_GROW_W'(1);
  end

  // enable and static select the stream upstream
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_flags;
  assign unused_flags = cfg.enable ^ cfg.static_region;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
