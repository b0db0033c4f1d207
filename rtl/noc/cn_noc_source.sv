// Network source: walks its nest over local GLB rows and streams tagged words under credit control.
module cn_noc_source
  import cn_pkg::*;
#(
    parameter int unsigned NODES = MAX_NODES,
    parameter int unsigned RETURN_DEPTH = 4  // covers the GLB read latency at one word per cycle
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // The enable bit is decoded by the node's plane logic.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cn_src_cfg_t                     src_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [       NODES-1:0] dest,
    input  logic                            start,
    input  logic                            half,
    input  logic         [             7:0] rank,        // walks of a resident source before this one
    input  logic                            flush,       // abort in progress
    input  logic                            restore,     // credits back to full
    input  logic         [       NODES-1:0] credit_in,
    // GLB read port
    output logic                            glb_req,
    output logic         [ GLB_LOCAL_W-1:0] glb_addr,
    input  logic                            glb_gnt,
    input  logic                            glb_rvalid,
    input  logic         [GLB_ROW_BITS-1:0] glb_rdata,
    input  logic                            glb_rerr,
    // router local input
    output logic                            word_valid,
    output cn_noc_word_t                    word,
    // status
    output logic                            finished,    // pulse, last word sent
    output logic                            read_error,  // pulse, uncorrectable row
    output logic                            busy,        // a read waits for grant or data
    output logic                            idle
);

  localparam int unsigned ADDR_OUT = 0;
  localparam int unsigned TAG_ROW_OUT = 1;
  localparam int unsigned TAG_COL_OUT = 2;
  localparam int unsigned NEST_OUTPUTS = 3;
  localparam int unsigned SLOT_W = $clog2(RETURN_DEPTH + 1);
  localparam int unsigned FIFO_COUNT_W = $clog2(RETURN_DEPTH + 1);

  logic running;
  logic flip_bank;
  logic grant;
  logic waiting;
  logic held;
  logic want;
  logic nest_clear;
  logic [SLOT_W-1:0] slots;
  logic walk_start;

  // ==========================================================================
  // ADDRESS AND TAG WALK
  // ==========================================================================
  logic [NEST_OUTPUTS-1:0][GLB_LOCAL_W-1:0] nest_base;
  logic [NEST_OUTPUTS-1:0][NEST_LEVELS-1:0][GLB_LOCAL_W-1:0] nest_stride;
  logic [NEST_OUTPUTS-1:0][GLB_LOCAL_W-1:0] nest_value;
  logic nest_valid;

  // RESIDENT BASE
  // A resident walk starts two cycles after the tile, at base + rank x the
  // words of one walk. The product is built in registers from the held
  // configuration, so no multiplier sits on the start path.
  logic [1:0][GLB_LOCAL_W-1:0] count_pair;
  logic [GLB_LOCAL_W-1:0] walk_words;
  logic [7:0] rank_q;
  logic [GLB_LOCAL_W-1:0] rank_offset;
  logic [1:0] resident_start;

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      count_pair[p] <= (GLB_LOCAL_W'(src_cfg.count_m1[2*p]) + 1'b1) * (GLB_LOCAL_W'(src_cfg.count_m1[2*p+1]) + 1'b1);
    end
    walk_words <= count_pair[0] * count_pair[1];
    if (start) rank_q <= rank;
    rank_offset <= GLB_LOCAL_W'(rank_q) * walk_words;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      resident_start <= '0;
    end else begin
      resident_start <= {resident_start[0], start && src_cfg.resident};
    end
  end

  assign walk_start = src_cfg.resident ? resident_start[1] : start;

  always_comb begin
    nest_base[ADDR_OUT] = src_cfg.base + (src_cfg.resident ? rank_offset : '0);
    nest_base[TAG_ROW_OUT] = GLB_LOCAL_W'(src_cfg.tag_base.row);
    nest_base[TAG_COL_OUT] = GLB_LOCAL_W'(src_cfg.tag_base.col);
    for (int l = 0; l < NEST_LEVELS; l++) begin
      nest_stride[ADDR_OUT][l] = src_cfg.stride[l][GLB_LOCAL_W-1:0];
      nest_stride[TAG_ROW_OUT][l] = GLB_LOCAL_W'(src_cfg.tag_row_step[l]);
      nest_stride[TAG_COL_OUT][l] = GLB_LOCAL_W'(src_cfg.tag_col_step[l]);
    end
  end

  // The walk's level flags are not needed here.
  /* verilator lint_off PINCONNECTEMPTY */
  cn_loop_nest #(
      .LEVELS (NEST_LEVELS),
      .COUNT_W(8),
      .OUTPUTS(NEST_OUTPUTS),
      .WIDTH  (GLB_LOCAL_W)
  ) u_nest (
      .clk       (clk),
      .rst_n     (rst_n),
      .count_m1  (src_cfg.count_m1),
      .base      (nest_base),
      .stride    (nest_stride),
      .start     (walk_start),
      .advance   (grant),
      .clear     (nest_clear),
      .valid     (nest_valid),
      .value     (nest_value),
      .at_first  (),
      .at_last   (),
      .completes (),
      .final_step()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // READ ISSUE
  // ==========================================================================
  // A request that is not granted stays up with the same address, even
  // through an abort, so the walk is cleared only when nothing waits.
  assign want = running && nest_valid && (slots < SLOT_W'(RETURN_DEPTH));
  assign glb_req = want || held;
  assign glb_addr = nest_value[ADDR_OUT] ^ {flip_bank, {GLB_BANK_BIT{1'b0}}};
  assign grant = glb_req && glb_gnt;
  assign waiting = glb_req && !glb_gnt;
  assign nest_clear = flush && !waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      held <= waiting;
    end
  end

  // ==========================================================================
  // READ RETURN
  // ==========================================================================
  logic [GLB_RD_LATENCY-1:0] pipe_valid;
  cn_tag_t [GLB_RD_LATENCY-1:0][1:0] pipe_tag;
  cn_tag_t [1:0] issue_tag;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_empty;
  // Occupancy flags are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_full;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  cn_noc_word_t fifo_in;
  cn_noc_word_t fifo_out;

  always_comb begin
    issue_tag[0].row = nest_value[TAG_ROW_OUT][NOC_ID_W-1:0];
    issue_tag[0].col = nest_value[TAG_COL_OUT][NOC_ID_W-1:0];
    issue_tag[1].row = issue_tag[0].row + src_cfg.tag_entry1.row;
    issue_tag[1].col = issue_tag[0].col + src_cfg.tag_entry1.col;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[GLB_RD_LATENCY-2:0], grant};
    end
  end

  always_ff @(posedge clk) begin
    pipe_tag <= {pipe_tag[GLB_RD_LATENCY-2:0], issue_tag};
  end

  assign fifo_push = glb_rvalid && pipe_valid[GLB_RD_LATENCY-1] && !flush;
  assign fifo_in.tag = pipe_tag[GLB_RD_LATENCY-1];
  assign fifo_in.data = glb_rdata;
  assign read_error = fifo_push && glb_rerr;

  cn_fifo #(
      .WIDTH($bits(cn_noc_word_t)),
      .DEPTH(RETURN_DEPTH)
  ) u_return (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (fifo_push),
      .push_data(fifo_in),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (fifo_out),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  // ==========================================================================
  // SEND UNDER CREDITS
  // ==========================================================================
  logic credit_ready;
  logic credit_full;

  assign fifo_pop = !fifo_empty && credit_ready && !flush;
  assign word_valid = fifo_pop;
  assign word = fifo_out;

  cn_noc_credit #(
      .NODES(NODES)
  ) u_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .restore  (restore),
      .dest     (dest),
      .send     (fifo_pop),
      .credit_in(credit_in),
      .ready    (credit_ready),
      .full     (credit_full)
  );

  // Slots count words granted and not yet sent, so reads never outrun the return FIFO.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slots <= '0;
    end else begin
      slots <= slots + SLOT_W'(grant) - SLOT_W'(fifo_pop);
    end
  end

  // ==========================================================================
  // TILE STATE
  // ==========================================================================
  assign finished = running && !nest_valid && !held && (pipe_valid == '0) && fifo_empty;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running <= 1'b0;
    end else if (walk_start) begin
      running <= 1'b1;
    end else if (finished) begin
      running <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flip_bank <= 1'b0;
    end else if (start) begin
      flip_bank <= half && src_cfg.streaming;
    end
  end

  assign busy = held || (pipe_valid != '0);
  assign idle = !running && !busy && fifo_empty && credit_full;

endmodule
