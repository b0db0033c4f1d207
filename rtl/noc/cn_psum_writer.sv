// Psum region writer: stores each drained 256-bit word as two rows at the next step of its nest.
module cn_psum_writer
  import cn_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    // The enable bit is decoded by the psum network logic.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cn_nest_cfg_t                    nest_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            start,
    input  logic                            flush,
    // words from the drain queue
    input  logic                            in_valid,
    input  logic         [ PSUM_WORD_W-1:0] in_data,
    output logic                            in_pop,
    // GLB write port
    output logic                            glb_req,
    output logic         [ GLB_LOCAL_W-1:0] glb_addr,
    output logic         [GLB_ROW_BITS-1:0] glb_wdata,
    input  logic                            glb_gnt,
    // status
    output logic                            finished,   // pulse, last write granted
    output logic                            waiting     // a request waits for its grant
);

  logic running;
  logic upper;  // the next write is lanes 4-7 to bank 1
  logic grant;
  logic held;
  logic want;
  logic nest_clear;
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
  // WRITE ISSUE
  // ==========================================================================
  // A request that is not granted stays up with the same row and data, even
  // through an abort, so the walk is cleared only when nothing waits.
  assign want = running && nest_valid && in_valid;
  assign glb_req = want || held;
  assign glb_addr = {upper, nest_row};
  assign glb_wdata = upper ? in_data[PSUM_WORD_W-1:GLB_ROW_BITS] : in_data[GLB_ROW_BITS-1:0];
  assign grant = glb_req && glb_gnt;
  assign waiting = glb_req && !glb_gnt;
  assign nest_clear = flush && !waiting;
  assign in_pop = grant && upper;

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
  // TILE STATE
  // ==========================================================================
  assign finished = running && !nest_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end else if (finished) begin
      running <= 1'b0;
    end
  end

endmodule
