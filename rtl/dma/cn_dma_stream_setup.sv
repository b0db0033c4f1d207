// Per-job offsets, padding split and span bounds of one stream, with one shared multiplier.
module cn_dma_stream_setup
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    localparam int unsigned STEPS = 37,
    localparam int unsigned STEP_W = 6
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

  typedef enum logic [2:0] {
    DEST_NONE,
    DEST_OFFSET,
    DEST_OFFSET_HIGH,
    DEST_COORD1,
    DEST_COORD2,
    DEST_BYTES
  } dest_e;

  logic running;
  logic [STEP_W-1:0] step;
  logic [1:0] level;
  logic [2:0] byte_sel;
  logic signed [16:0] mul_a;
  logic signed [16:0] mul_b;
  dest_e mul_dest;
  logic [2:0] mul_sel;
  logic signed [16:0] op_a;
  logic signed [16:0] op_b;
  dest_e op_dest;
  logic [2:0] op_sel;
  logic signed [33:0] product;
  dest_e product_dest;
  logic [2:0] product_sel;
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

  assign slice = pad_enable && cfg.slice;
  assign contiguous = !slice && cfg.stride1 == 32'($unsigned(cfg.elem_bytes));
  assign padding = pad_enable && cfg.extent1 != '0;

  // STEP COUNTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      step <= '0;
    end else if (start) begin
      running <= 1'b1;
      step <= '0;
    end else if (running) begin
      if (step == STEP_W'(STEPS - 1)) running <= 1'b0;
      step <= step + 1'b1;
    end
  end
  assign done = running && step == STEP_W'(STEPS - 1);

  // MULTIPLIER OPERANDS
  // Steps 0 to 15 form the tile products, four levels each of the stride's low and high halves and of both
  // coordinate steps. Steps 24 to 29 form the byte counts and the lead offset, once the padding split of the tile
  // products has settled.
  assign level = step[1:0];
  assign byte_sel = 3'(step - STEP_W'(24));

  always_comb begin
    mul_a = 17'($unsigned(tile[level]));
    mul_b = '0;
    mul_dest = DEST_NONE;
    mul_sel = byte_sel;
    if (running && step < STEP_W'(16)) begin
      case (step[3:2])
        2'd0: begin
          mul_b = $signed({1'b0, cfg.tile_stride[level][15:0]});
          mul_dest = DEST_OFFSET;
        end
        2'd1: begin
          mul_b = 17'($signed(cfg.tile_stride[level][31:16]));
          mul_dest = DEST_OFFSET_HIGH;
        end
        2'd2: begin
          mul_b = 17'($signed(cfg.tile_coord1[level]));
          mul_dest = DEST_COORD1;
        end
        default: begin
          mul_b = 17'($signed(cfg.tile_coord2[level]));
          mul_dest = DEST_COORD2;
        end
      endcase
    end else if (running && step >= STEP_W'(24) && step < STEP_W'(30)) begin
      mul_dest = DEST_BYTES;
      mul_a = $signed({1'b0, lead_elems});
      mul_b = $signed({1'b0, cfg.elem_bytes});
      case (byte_sel)
        3'd1: mul_a = $signed({1'b0, data_elems});
        3'd2: mul_a = $signed({1'b0, tail_elems});
        3'd3: mul_a = $signed({1'b0, cfg.count1});
        3'd4: mul_b = $signed({1'b0, cfg.stride1[15:0]});
        3'd5: mul_b = 17'($signed(cfg.stride1[31:16]));
        default: ;
      endcase
    end
  end

  // The operands are registered ahead of the multiply, so the product stage holds nothing but the multiplier.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_dest <= DEST_NONE;
      product_dest <= DEST_NONE;
    end else begin
      op_dest <= mul_dest;
      product_dest <= op_dest;
    end
  end

  // ARITHMETIC
  // Operands and the later stages run freely on held inputs, so only the destinations need a reset.
  always_ff @(posedge clk) begin
    op_a <= mul_a;
    op_b <= mul_b;
    op_sel <= mul_sel;
    product <= op_a * op_b;
    product_sel <= op_sel;

    // tile products
    if (start) begin
      tile_offset <= '0;
      tile_coord1 <= '0;
      tile_coord2 <= '0;
    end
    case (product_dest)
      DEST_OFFSET: tile_offset <= tile_offset + AXI_ADDR_W'(product);
      DEST_OFFSET_HIGH: tile_offset <= tile_offset + (AXI_ADDR_W'(product) << 16);
      DEST_COORD1: tile_coord1 <= tile_coord1 + 19'(product);
      DEST_COORD2: tile_coord2 <= tile_coord2 + 19'(product);
      DEST_BYTES: begin
        case (product_sel)
          3'd0: lead_bytes <= product[31:0];
          3'd1: data_bytes <= product[31:0];
          3'd2: tail_bytes <= product[31:0];
          3'd3: run_bytes <= product[31:0];
          3'd4: offset_low <= product[31:0];
          default: offset_high <= product[32:0];
        endcase
      end
      default: ;
    endcase

    // origins
    base_addr <= cfg.dram_base + tile_offset;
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
    tail_elems <= cfg.count1 - high_elem;

    // span bounds
    data_offset <= (AXI_ADDR_W'(offset_high) << 16) + AXI_ADDR_W'(offset_low);
    lead_m1 <= lead_bytes - 1'b1;
    tail_m1 <= tail_bytes - 1'b1;
    run_m1 <= (slice ? 32'(cfg.elem_bytes) : run_bytes) - 1'b1;
    span_m1 <= (contiguous ? data_bytes : 32'(cfg.elem_bytes)) - 1'b1;
    start_addr <= base_addr + (slice ? '0 : data_offset);
    stop_addr <= start_addr + AXI_ADDR_W'(span_m1);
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
    walk.extent2 = cfg.extent2;
    walk.pad_rows = pad_enable;
    walk.count2 = cfg.count2;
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
      walk.count3 = cfg.count2;
      walk.count2 = cfg.count1;
      walk.stride3 = cfg.stride2;
      walk.stride2 = cfg.stride1;
      walk.stride1 = cfg.stride3;
      walk.glb_stride3 = cfg.glb_stride2;
      walk.glb_stride2 = 16'((17'(cfg.elem_bytes) + 17'd15) >> 4);
    end
    walk.has_lead = lead_elems != '0;
    walk.has_tail = tail_elems != '0;
    walk.lead_m1 = lead_m1;
    walk.tail_m1 = tail_m1;
    walk.run_m1 = run_m1;
    walk.pad_value = cfg.pad_value;
  end

  // enable and static select the stream upstream
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_flags;
  assign unused_flags = cfg.enable ^ cfg.static_region;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
