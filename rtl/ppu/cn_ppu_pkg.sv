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
  localparam int unsigned LANE_LATENCY = 6;
  localparam int unsigned QUEUE_DEPTH = 24;  // outputs, split over two banks
  localparam int unsigned CREDIT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned NEST_COUNT_W = 8;  // nest counts minus one

  // ==========================================================================
  // RECORDS
  // ==========================================================================
  // one channel as laid out in the low 54 bits of its 8-byte record
  typedef struct packed {
    logic [5:0]  shift;
    logic [15:0] multiplier;
    logic [31:0] bias;
  } cn_ppu_param_t;

  localparam int unsigned PARAM_W = $bits(cn_ppu_param_t);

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

  typedef struct packed {
    logic                    tile_enable;      // enabled, node in the mask and final psums drain here
    logic                    out_streaming;
    logic [OUT_ADDR_W-1:0]   out_base;
    logic [CHAN_W-1:0]       chan_base;
    logic [GLB_LOCAL_W-1:0]  param_base;
    logic                    param_streaming;
    logic [CHAN_COUNT_W-1:0] param_channels;
    logic signed [7:0]       zero_point;
    logic signed [7:0]       clamp_min;
    logic signed [7:0]       clamp_max;
    cn_ppu_nest_cfg_t        nest;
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

endpackage
