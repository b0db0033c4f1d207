// Affine loop-nest walker: per-level counts, several address outputs, adders only.
module cn_loop_nest #(
    parameter int unsigned LEVELS  = 4,
    parameter int unsigned COUNT_W = 8,
    parameter int unsigned OUTPUTS = 1,
    parameter int unsigned WIDTH   = 16
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [ LEVELS-1:0][      COUNT_W-1:0] count_m1,  // level 0 is outermost
    input  logic [OUTPUTS-1:0][        WIDTH-1:0] base,
    input  logic [OUTPUTS-1:0][LEVELS-1:0][WIDTH-1:0] stride,
    input  logic                                  start,  // load step zero
    input  logic                                  advance,  // consume the current step
    input  logic                                  clear,  // abandon the walk
    output logic                                  valid,  // a step is presented
    output logic [OUTPUTS-1:0][        WIDTH-1:0] value,
    output logic [ LEVELS-1:0]                    at_first,  // index of each level is zero
    output logic [ LEVELS-1:0]                    at_last,  // index of each level is its count minus one
    output logic [ LEVELS-1:0]                    completes,  // every inner level at its last index
    output logic                                  final_step
);

  logic [LEVELS-1:0][COUNT_W-1:0] index;
  // origin[o][k] is output o at the start of the current iteration of level k
  logic [OUTPUTS-1:0][LEVELS-1:0][WIDTH-1:0] origin;
  logic [LEVELS-1:0] bump;  // level k increments at this step

  // LEVEL FLAGS
  always_comb begin
    for (int k = 0; k < LEVELS; k++) begin
      at_first[k] = index[k] == '0;
      at_last[k]  = index[k] == count_m1[k];
    end
    completes[LEVELS-1] = 1'b1;
    for (int k = LEVELS - 2; k >= 0; k--) completes[k] = completes[k+1] && at_last[k+1];
    final_step = completes[0] && at_last[0];
    for (int k = 0; k < LEVELS; k++) bump[k] = completes[k] && !at_last[k];
    for (int o = 0; o < OUTPUTS; o++) value[o] = origin[o][LEVELS-1];
  end

  // WALK
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= 1'b0;
      index <= '0;
      origin <= '0;
    end else if (start) begin
      valid <= 1'b1;
      index <= '0;
      for (int o = 0; o < OUTPUTS; o++) begin
        for (int k = 0; k < LEVELS; k++) origin[o][k] <= base[o];
      end
    end else if (valid && advance) begin
      if (final_step) begin
        valid <= 1'b0;
      end else begin
        // exactly one level bumps; levels inside it restart from its new origin
        for (int k = 0; k < LEVELS; k++) begin
          if (bump[k]) begin
            index[k] <= index[k] + 1'b1;
            for (int o = 0; o < OUTPUTS; o++) begin
              for (int j = k; j < LEVELS; j++) origin[o][j] <= origin[o][k] + stride[o][k];
            end
          end else if (completes[k]) begin
            index[k] <= '0;
          end
        end
      end
    end
  end

endmodule
