// Psum region reader: walks its nest and presents each 256-bit psum word in order.
module cn_psum_reader
  import cn_pkg::*;
#(
    parameter int unsigned RETURN_DEPTH = 4  // words, covers two reads per word and the GLB latency
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // The enable bit is decoded by the psum network logic.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cn_nest_cfg_t                    nest_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            start,
    input  logic                            flush,
    // GLB read port
    output logic                            glb_req,
    output logic         [ GLB_LOCAL_W-1:0] glb_addr,
    input  logic                            glb_gnt,
    input  logic                            glb_rvalid,
    input  logic         [GLB_ROW_BITS-1:0] glb_rdata,
    input  logic                            glb_rerr,
    // words to the drain adder
    output logic                            out_valid,
    output logic         [ PSUM_WORD_W-1:0] out_data,
    input  logic                            out_ready,
    // status
    output logic                            read_error,
    output logic                            busy
);

  localparam int unsigned SLOT_W = $clog2(RETURN_DEPTH + 1);

  logic running;
  logic upper;  // the next read is lanes 4-7 from bank 1
  logic grant;
  logic waiting;
  logic held;
  logic want;
  logic nest_clear;
  logic [SLOT_W-1:0] slots;
  logic nest_valid;
  logic [GLB_ROW_W-1:0] nest_row;
  logic [NEST_LEVELS-1:0][GLB_ROW_W-1:0] nest_stride;

  // ==========================================================================
  // ROW WALK
  // ==========================================================================
  always_comb begin
    for (int l = 0; l < NEST_LEVELS; l++) nest_stride[l] = nest_cfg.stride[l][GLB_ROW_W-1:0];
  end

  // The walk's level flags are not needed here.
  /* verilator lint_off PINCONNECTEMPTY */
  cn_loop_nest #(
      .LEVELS (NEST_LEVELS),
      .COUNT_W(8),
      .OUTPUTS(1),
      .WIDTH  (GLB_ROW_W)
  ) u_nest (
      .clk       (clk),
      .rst_n     (rst_n),
      .count_m1  (nest_cfg.count_m1),
      .base      (nest_cfg.base),
      .stride    (nest_stride),
      .start     (start),
      .advance   (grant && upper),
      .clear     (nest_clear),
      .valid     (nest_valid),
      .value     (nest_row),
      .at_first  (),
      .at_last   (),
      .completes (),
      .final_step()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // READ ISSUE
  // ==========================================================================
  // A word's slot is taken with its lower read, so the upper read never waits for space.
  assign want = running && nest_valid && (upper || (slots < SLOT_W'(RETURN_DEPTH)));
  assign glb_req = want || held;
  assign glb_addr = {upper, nest_row};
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

  always_ff @(posedge clk) begin
    if (!rst_n || nest_clear) begin
      upper <= 1'b0;
    end else if (grant) begin
      upper <= !upper;
    end
  end

  // ==========================================================================
  // READ RETURN
  // ==========================================================================
  logic [GLB_RD_LATENCY-1:0] pipe_valid;
  logic [GLB_RD_LATENCY-1:0] pipe_upper;
  logic [GLB_ROW_BITS-1:0] lower_data;
  logic return_valid;
  logic fifo_push;
  logic fifo_pop;
  logic fifo_empty;
  // Occupancy flags are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_full;
  logic [SLOT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      pipe_upper <= '0;
    end else begin
      pipe_valid <= {pipe_valid[GLB_RD_LATENCY-2:0], grant};
      pipe_upper <= {pipe_upper[GLB_RD_LATENCY-2:0], upper};
    end
  end

  assign return_valid = glb_rvalid && pipe_valid[GLB_RD_LATENCY-1] && !flush;
  assign fifo_push = return_valid && pipe_upper[GLB_RD_LATENCY-1];
  assign read_error = return_valid && glb_rerr;

  always_ff @(posedge clk) begin
    if (return_valid && !pipe_upper[GLB_RD_LATENCY-1]) lower_data <= glb_rdata;
  end

  cn_fifo #(
      .WIDTH(PSUM_WORD_W),
      .DEPTH(RETURN_DEPTH)
  ) u_return (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush || start),
      .push     (fifo_push),
      .push_data({glb_rdata, lower_data}),
      .full     (fifo_full),
      .pop      (fifo_pop),
      .pop_data (out_data),
      .empty    (fifo_empty),
      .count    (fifo_count)
  );

  assign out_valid = !fifo_empty && !flush;
  assign fifo_pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      slots <= '0;
    end else begin
      slots <= slots + SLOT_W'(grant && !upper) - SLOT_W'(fifo_pop);
    end
  end

  // ==========================================================================
  // TILE STATE
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end else if (!nest_valid && !held) begin
      running <= 1'b0;
    end
  end

  assign busy = held || (pipe_valid != '0);

endmodule
