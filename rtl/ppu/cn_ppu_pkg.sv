// Widths and records of the vector post-processor.
package cn_ppu_pkg;
  import cn_pkg::*;

  // ==========================================================================
  // SIZES
  // ==========================================================================
  localparam int unsigned PPU_CHANNELS = 64;
  localparam int unsigned CHAN_W = 6;
  localparam int unsigned CHAN_COUNT_W = 7;  // 0 to 64
  localparam int unsigned PARAM_BANKS = LANES;  // bank b holds channels b, b+8, ...
  localparam int unsigned PARAM_ENTRIES = PPU_CHANNELS / PARAM_BANKS;
  localparam int unsigned PARAM_ROWS_W = 6;  // 0 to 32 rows of two records
  localparam int unsigned OUT_ADDR_W = 13;  // 8-byte unit: bank, row, half
  localparam int unsigned OUT_BANK_BIT = 12;
  localparam int unsigned OUT_WORDS = 2;  // drain words per cycle
  localparam int unsigned OUT_UNIT_W = LANES * 8;
  localparam int unsigned INT_LANE_LATENCY = 6;
  localparam int unsigned FLOAT_LANE_LATENCY = 7;
  localparam int unsigned LANE_LATENCY = 7;  // both lane kinds, the integer one delayed by a register
  localparam int unsigned QUEUE_DEPTH = 24;  // outputs, split over two banks
  localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned NEST_COUNT_W = 8;  // nest counts minus one
  localparam int unsigned DW_POOL = DW_CLUSTER + 1;  // pooling geometry
  localparam int unsigned DW_POOL_EXTENT = DW_PSUM_RD;  // bits [31:16], columns and rows cut from the block

  // ==========================================================================
  // RECORDS
  // ==========================================================================
  // one channel as laid out in its 8-byte record; an FP8 layer reads bytes 4 to 7 as its scale
  typedef struct packed {
    logic [15:0] scale_high;  // byte 6 bits [5:0] are the integer shift
    logic [15:0] multiplier;
    logic [31:0] bias;
  } cn_ppu_param_t;

  localparam int unsigned PARAM_W = $bits(cn_ppu_param_t);

  // binary32 value with a wider biased exponent, normalized below 2^-126 too
  localparam int unsigned FLOAT_EXP_W = 10;

  typedef struct packed {
    logic                   sign;
    logic                   nan;
    logic                   infinite;
    logic                   zero;
    logic [FLOAT_EXP_W-1:0] exponent;     // signed
    logic [23:0]            significand;  // leading one at bit 23
  } cn_ppu_float_t;

  // Levels with a count of one are removed and the others packed towards the
  // inner end, so the innermost level has a count of two or more whenever the
  // walk has more than one step.
  typedef struct packed {
    logic [NEST_LEVELS-1:0][NEST_COUNT_W-1:0] count_m1;          // level 0 is outermost
    logic [NEST_COUNT_W-1:0]                  inner_penult;      // innermost count minus two
    logic [NEST_LEVELS-1:0][OUT_ADDR_W-1:0]   addr_stride;
    logic [NEST_LEVELS-1:0][OUT_ADDR_W-1:0]   addr_stride_next;  // plus the innermost stride
    logic [NEST_LEVELS-1:0][CHAN_W-1:0]       chan_stride;
    logic [NEST_LEVELS-1:0][CHAN_W-1:0]       chan_stride_next;
  } cn_ppu_nest_cfg_t;

  // pooling pass; addresses in 8-byte units before the streaming flip
  typedef struct packed {
    logic                  enable;
    logic                  average;
    logic                  window3;
    logic [1:0]            stride;         // 1 to 3
    logic                  count_pad;
    logic [1:0]            pad_top;
    logic [1:0]            pad_left;
    logic [7:0]            in_height_m1;
    logic [7:0]            out_width_m1;
    logic [7:0]            out_height_m1;
    logic [7:0]            valid_width_m1;  // columns the store keeps
    logic [7:0]            valid_height_m1; // rows the store keeps at the last row tile
    logic [2:0]            groups_m1;
    logic                  sparse;         // a pixel spans twice its pooled groups
    logic                  across;         // windows reach into the previous row tile
    logic [1:0]            skip_first;     // pooled rows left out at the first row tile
    logic [1:0]            extra_last;     // pooled rows added at the last row tile
    logic [7:0]            first_rank;     // rank of the first row tile's final tile
    logic [7:0]            last_rank;
    logic [OUT_ADDR_W-1:0] first_addr;     // unit of the first window's top-left element
    logic [OUT_ADDR_W-1:0] pool_base;
    logic [OUT_ADDR_W-1:0] pitch;          // one input column
    logic [OUT_ADDR_W-1:0] row_stride;     // one input row
    logic [OUT_ADDR_W-1:0] column_step;    // one output column
    logic [OUT_ADDR_W-1:0] line_step;      // one output row
    logic [OUT_ADDR_W-1:0] block_units;    // one tile's block
    logic [OUT_ADDR_W-1:0] pool_line;      // one pooled row
    logic                  float_mode;
    logic                  e5m2;
    logic [7:0]            zero_point;
  } cn_ppu_pool_cfg_t;

  typedef struct packed {
    logic tile_enable;  // enabled, node in the mask and final psums drain here
    logic out_streaming;
    logic [OUT_ADDR_W-1:0] out_base;
    logic [CHAN_W-1:0] chan_base;
    logic [GLB_LOCAL_W-1:0] param_base;
    logic param_streaming;
    logic [CHAN_COUNT_W-1:0] param_channels;
    logic signed [7:0] zero_point;
    logic signed [7:0] clamp_min;
    logic signed [7:0] clamp_max;
    logic float_mode;  // FP8 psums and outputs
    logic e5m2;
    logic [31:0] float_clamp_min;  // binary32 values of the FP8 clamp fields
    logic [31:0] float_clamp_max;
    cn_ppu_pool_cfg_t pool;
    cn_ppu_nest_cfg_t nest;
  } cn_ppu_active_t;

  // place of one 8-byte output in the tile
  typedef struct packed {
    logic [OUT_ADDR_W-1:0] addr;
    logic                  final_step;  // last output of the tile
    logic                  pairs;       // the next output is the other half of the same row
  } cn_ppu_meta_t;

  // one 8-byte output on its way to the global buffer
  typedef struct packed {
    logic [OUT_UNIT_W-1:0] data;
    cn_ppu_meta_t          meta;
  } cn_ppu_entry_t;

  localparam int unsigned ENTRY_W = $bits(cn_ppu_entry_t);

  // ==========================================================================
  // FP8 VALUES
  // ==========================================================================
  // exact binary32 value of an E4M3 or E5M2 byte, NaN as the quiet NaN
  function automatic logic [31:0] fp8_value(input logic [7:0] value, input logic is_e5m2);
    logic [4:0] field;
    logic [2:0] fraction;
    logic [9:0] exponent;
    if (is_e5m2) begin
      field = value[6:2];
      fraction = {value[1:0], 1'b0};
      exponent = 10'(field) - 10'd15 + 10'd127;
      if (field == 5'h1F) return value[1:0] == '0 ? {value[7], 8'hFF, 23'd0} : 32'h7FC0_0000;
    end else begin
      field = {1'b0, value[6:3]};
      fraction = value[2:0];
      exponent = 10'(field) - 10'd7 + 10'd127;
      if (value[6:0] == 7'h7F) return 32'h7FC0_0000;
    end
    if (field != '0) return {value[7], exponent[7:0], fraction, 20'd0};
    if (fraction == '0) return {value[7], 31'd0};

    // subnormal, normalized on its leading fraction bit
    if (fraction[2]) return {value[7], exponent[7:0], fraction[1:0], 21'd0};
    if (fraction[1]) return {value[7], 8'(exponent - 10'd1), fraction[0], 22'd0};
    return {value[7], 8'(exponent - 10'd2), 23'd0};
  endfunction

endpackage
