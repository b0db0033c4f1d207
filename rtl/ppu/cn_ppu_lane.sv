// One post-processor lane: bias, scale, rounding shift, zero point and clamp.
module cn_ppu_lane
  import cn_ppu_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic          [31:0] psum,
    input  cn_ppu_param_t        param,
    input  logic signed   [ 7:0] zero_point,
    input  logic signed   [ 7:0] clamp_min,
    input  logic signed   [ 7:0] clamp_max,
    output logic                 out_valid,
    output logic          [ 7:0] result
);

  localparam int unsigned PRODUCT_W = 48;
  localparam int unsigned ROUNDED_W = 14;  // saturated quotient, far outside the int8 range
  localparam int unsigned SUM_W = ROUNDED_W + 1;
  localparam logic signed [ROUNDED_W-1:0] ROUNDED_MAX = ROUNDED_W'(4095);
  localparam logic signed [ROUNDED_W-1:0] ROUNDED_MIN = -ROUNDED_W'(4096);

  logic [INT_LANE_LATENCY-1:0] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[INT_LANE_LATENCY-2:0], in_valid};
  end

  assign out_valid = stage_valid[INT_LANE_LATENCY-1];

  // ==========================================================================
  // BIAS ADD
  // ==========================================================================
  logic [31:0] biased;
  logic [15:0] multiplier_1;
  logic [ 5:0] shift_1;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      biased <= psum + param.bias;
      multiplier_1 <= param.multiplier;
      shift_1 <= param.scale_high[5:0];
    end
  end

  // ==========================================================================
  // PARTIAL PRODUCTS
  // ==========================================================================
  // The signed upper half times the unsigned multiplier stays within 32 bits.
  logic        [31:0] product_low;
  logic signed [31:0] product_high;
  logic        [ 5:0] shift_2;

  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      product_low <= biased[15:0] * multiplier_1;
      product_high <= $signed(biased[31:16]) * $signed({1'b0, multiplier_1});
      shift_2 <= shift_1;
    end
  end

  // ==========================================================================
  // PRODUCT
  // ==========================================================================
  logic signed [PRODUCT_W-1:0] product;
  logic        [          5:0] shift_3;

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      product <= {product_high + $signed({16'd0, product_low[31:16]}), product_low[15:0]};
      shift_3 <= shift_2;
    end
  end

  // ==========================================================================
  // ROUNDING SHIFT
  // ==========================================================================
  // The product magnitude is below 2^47, so every shift of 48 or more leaves
  // less than one half and rounds to zero. The shifter covers 0 to 47 only.
  logic                        beyond;
  logic        [PRODUCT_W-1:0] below_mask;  // bits shifted out
  logic        [PRODUCT_W-1:0] half_mask;  // most significant bit shifted out
  logic signed [PRODUCT_W-1:0] truncated;
  logic                        round_up;

  always_comb begin
    beyond = shift_3 >= 6'(PRODUCT_W);
    below_mask = ~({PRODUCT_W{1'b1}} << shift_3);
    half_mask = below_mask ^ (below_mask >> 1);
    truncated = product >>> shift_3;
    // half to even: up when above half, or exactly half with an odd quotient
    round_up = |(product & half_mask) && (|(product & below_mask & ~half_mask) || truncated[0]);
  end

  logic signed [PRODUCT_W-1:0] quotient_floor;
  logic                        round_up_4;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      quotient_floor <= beyond ? '0 : truncated;
      round_up_4 <= round_up && !beyond;
    end
  end

  // ==========================================================================
  // ROUNDING INCREMENT
  // ==========================================================================
  logic                        floor_high;
  logic                        floor_low;
  logic signed [ROUNDED_W-1:0] floor_narrow;
  logic signed [ROUNDED_W-1:0] rounded;

  always_comb begin
    floor_high = !quotient_floor[PRODUCT_W-1] && |quotient_floor[PRODUCT_W-2:ROUNDED_W-2];
    floor_low  = quotient_floor[PRODUCT_W-1] && !(&quotient_floor[PRODUCT_W-2:ROUNDED_W-2]);
    if (floor_high) floor_narrow = ROUNDED_MAX;
    else if (floor_low) floor_narrow = ROUNDED_MIN;
    else floor_narrow = quotient_floor[ROUNDED_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (stage_valid[3]) rounded <= floor_narrow + ROUNDED_W'(round_up_4);
  end

  // ==========================================================================
  // ZERO POINT AND CLAMP
  // ==========================================================================
  logic signed [SUM_W-1:0] shifted;
  logic signed [SUM_W-1:0] floor_clamped;
  logic signed [      7:0] clamped;

  always_comb begin
    shifted = SUM_W'(rounded) + SUM_W'(zero_point);
    floor_clamped = (shifted < SUM_W'(clamp_min)) ? SUM_W'(clamp_min) : shifted;
    clamped = (floor_clamped > SUM_W'(clamp_max)) ? clamp_max : floor_clamped[7:0];
  end

  always_ff @(posedge clk) begin
    if (stage_valid[4]) result <= clamped;
  end

endmodule
