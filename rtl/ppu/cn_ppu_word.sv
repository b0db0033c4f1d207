// Eight post-processor lanes of one drain word and the word's output record.
module cn_ppu_word
  import cn_pkg::*;
  import cn_ppu_pkg::*;
#(
    parameter bit FLOAT = 1'b1  // FP8 lanes beside the integer ones
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    input  logic                            in_valid,
    input  logic          [LANES-1:0][31:0] psum,
    input  cn_ppu_param_t [LANES-1:0]       param,
    input  cn_ppu_meta_t                    in_meta,
    input  logic signed   [      7:0]       zero_point,
    input  logic signed   [      7:0]       clamp_min,
    input  logic signed   [      7:0]       clamp_max,
    input  logic                            float_mode,
    // a word without FP8 lanes leaves the FP8 settings unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            e5m2,
    input  logic          [     31:0]       float_clamp_min,
    input  logic          [     31:0]       float_clamp_max,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            out_valid,
    output cn_ppu_entry_t                   out_entry
);

  // ==========================================================================
  // LANES
  // ==========================================================================
  // Each lane keeps its own valid chain for its register enables. The record
  // valid below is the one that is flushed, and the checker compares the two.
  // The integer result takes one more register to match the FP8 lane.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] lane_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANES-1:0] int_valid;
  logic [LANES-1:0] int_valid_q;
  logic [LANES-1:0] float_valid;
  logic [LANES-1:0][7:0] int_result;
  logic [LANES-1:0][7:0] int_result_q;
  logic [LANES-1:0][7:0] float_result;
  logic [LANES-1:0][7:0] lane_result;
  logic int_in_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic float_in_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign int_in_valid   = in_valid && !float_mode;
  assign float_in_valid = in_valid && float_mode;

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    cn_ppu_lane u_lane (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (int_in_valid),
        .psum      (psum[i]),
        .param     (param[i]),
        .zero_point(zero_point),
        .clamp_min (clamp_min),
        .clamp_max (clamp_max),
        .out_valid (int_valid[i]),
        .result    (int_result[i])
    );

    if (FLOAT) begin : g_float
      cn_ppu_float_lane u_float_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (float_in_valid),
          .psum      (psum[i]),
          .param     (param[i]),
          .e5m2      (e5m2),
          .clamp_low (float_clamp_min),
          .clamp_high(float_clamp_max),
          .out_valid (float_valid[i]),
          .result    (float_result[i])
      );
    end else begin : g_no_float
      assign float_valid[i]  = 1'b0;
      assign float_result[i] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) int_valid_q <= '0;
    else int_valid_q <= int_valid;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      if (int_valid[i]) int_result_q[i] <= int_result[i];
    end
  end

  assign lane_valid  = int_valid_q | float_valid;
  assign lane_result = float_mode ? float_result : int_result_q;

  // ==========================================================================
  // OUTPUT RECORD
  // ==========================================================================
  cn_ppu_meta_t [LANE_LATENCY-1:0] meta_pipe;
  logic         [LANE_LATENCY-1:0] meta_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) meta_valid <= '0;
    else meta_valid <= {meta_valid[LANE_LATENCY-2:0], in_valid};
  end

  always_ff @(posedge clk) begin
    if (in_valid) meta_pipe[0] <= in_meta;
    for (int s = 1; s < LANE_LATENCY; s++) begin
      if (meta_valid[s-1]) meta_pipe[s] <= meta_pipe[s-1];
    end
  end

  always_comb begin
    out_valid = meta_valid[LANE_LATENCY-1];
    out_entry.meta = meta_pipe[LANE_LATENCY-1];
    out_entry.data = lane_result;
  end

endmodule
