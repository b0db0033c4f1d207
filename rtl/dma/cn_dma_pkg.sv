// Record types passed between the stages of the DMA.
package cn_dma_pkg;
  import cn_pkg::*;

  localparam int unsigned BLOCK_W = AXI_ADDR_W - 5;  // 32-byte block index
  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned BYTES_W = 6;  // 1 to 32 bytes
  localparam int unsigned JOB_W = 3;
  localparam int unsigned JOBS = 8;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned ROB_BANKS = 8;
  localparam int unsigned ROB_BANK_W = 3;
  localparam int unsigned ROB_ORDER_ENTRIES = 64;  // default depth of the reorder buffer's issue-order queue
  localparam int unsigned WALK_W = 40;  // loop-nest arithmetic width
  localparam int unsigned PAGE_BLOCKS_W = 7;  // 4 KiB page is 128 blocks

  typedef enum logic [1:0] {
    SPAN_DATA = 2'd0,
    SPAN_PAD  = 2'd1,
    SPAN_END  = 2'd2
  } cn_span_kind_e;

  // one stream of one job, after the per-job arithmetic
  typedef struct packed {
    logic last;  // job end marker, nothing to walk
    logic [JOB_W-1:0] job;
    logic [RING_ID_W-1:0] ctx;
    logic [AXI_ADDR_W-1:0] start;  // first data byte of run (0, 0)
    logic [AXI_ADDR_W-1:0] stop;  // last byte of the first data span of run (0, 0)
    logic [GLB_GROW_W-1:0] row;
    logic row_flip;
    logic signed [19:0] coord2;
    logic signed [7:0] coord2_stride3;
    logic [15:0] extent2;
    logic pad_rows;
    logic [15:0] count2;
    logic [15:0] count3;
    logic signed [31:0] stride1;
    logic signed [31:0] stride2;
    logic signed [31:0] stride3;
    logic signed [15:0] glb_stride2;
    logic signed [15:0] glb_stride3;
    logic [15:0] data_elems;
    logic slice;  // counts, strides and rows of the nest are those of levels 2 and 1
    logic [15:0] lead_elems;
    logic [15:0] slices;
    logic signed [15:0] slice_row_step;
    logic contiguous;
    logic has_lead;
    logic has_tail;
    logic [31:0] lead_m1;
    logic [31:0] tail_m1;
    logic [31:0] run_m1;
    logic [7:0] pad_value;
    logic limit_on;
    logic [AXI_ADDR_W-1:0] limit;
    logic [AXI_ADDR_W-1:0] limit_m1;
    logic [31:0] span_m1;  // bytes of a data span, minus one
    logic [3:0] elem_pad;  // pad bytes after the data of every element
    logic [GLB_GROW_W-1:0] pair_step;  // GLB rows between the two slices of a merged pair
  } cn_walk_t;

  typedef struct packed {
    cn_span_kind_e kind;
    logic [AXI_ADDR_W-1:0] start;
    logic [AXI_ADDR_W-1:0] stop;
    logic run_first;
    logic run_last;
    logic [GLB_GROW_W-1:0] row;
    logic [7:0] pad_value;
    logic [JOB_W-1:0] job;
    logic [RING_ID_W-1:0] ctx;
    logic [GLB_GROW_W-1:0] row_step_m1;
  } cn_span_t;

  typedef struct packed {
    cn_span_kind_e kind;
    logic new_block;
    logic [BLOCK_W-1:0] block;
    logic [OFFSET_W-1:0] offset;
    logic [BYTES_W-1:0] bytes;
    logic run_first;
    logic run_last;
    logic [GLB_GROW_W-1:0] row;
    logic [7:0] pad_value;
    logic [JOB_W-1:0] job;
    logic [GLB_GROW_W-1:0] row_step_m1;  // GLB rows between the rows of a run, minus one
  } cn_chunk_t;

  typedef struct packed {
    logic last;  // job end marker
    logic [BLOCK_W-1:0] block;
    logic [JOB_W-1:0] job;
    logic [RING_ID_W-1:0] ctx;
    logic direct;  // the block fills two whole rows and no other chunk reads it
    logic [GLB_GROW_W-1:0] row;  // first of those rows
  } cn_block_t;

  typedef struct packed {
    logic last;  // job end marker
    logic [BLOCK_W-1:0] block;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic ecc_error;  // holds a byte of an uncorrectable row pair
    logic [GLB_GROW_W-1:0] ecc_row;
  } cn_piece_t;

endpackage
