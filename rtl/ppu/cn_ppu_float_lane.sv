// One post-processor lane for FP8 outputs: binary32 bias and scale, clamp and FP8 rounding.
module cn_ppu_float_lane
  import cn_ppu_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  logic          [31:0] psum,
    input  cn_ppu_param_t        param,
    input  logic                 e5m2,
    input  logic          [31:0] clamp_low,   // binary32 value of the clamp minimum
    input  logic          [31:0] clamp_high,
    output logic                 out_valid,
    output logic          [ 7:0] result
);

  localparam int unsigned SIG_W = 24;
  localparam int unsigned HALF_SIG_W = SIG_W / 2;
  localparam int unsigned PRODUCT_W = 2 * SIG_W;
  localparam int unsigned EXP_W = FLOAT_EXP_W;  // signed working exponent
  localparam int unsigned FP32_BIAS = 127;
  localparam int unsigned CODE_W = 12;
  localparam logic [31:0] QUIET_NAN = 32'h7FC0_0000;
  localparam logic [7:0] FP8_NAN = 8'h7F;

  logic [FLOAT_LANE_LATENCY-1:0] stage_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {stage_valid[FLOAT_LANE_LATENCY-2:0], in_valid};
  end

  assign out_valid = stage_valid[FLOAT_LANE_LATENCY-1];

  // Subnormal parameters are read as zero of the same sign.
  function automatic logic [31:0] flush_subnormal(input logic [31:0] value);
    return value[30:23] == '0 ? {value[31], 31'd0} : value;
  endfunction

  // ==========================================================================
  // BIAS ADD
  // ==========================================================================
  logic          [31:0] scale_0;
  logic          [31:0] scale_1;
  logic          [31:0] scale_2;
  logic          [31:0] bias_sum;
  logic          [ 9:0] bias_exponent;
  logic          [23:0] bias_significand;
  cn_ppu_float_t        biased;
  cn_ppu_float_t        biased_3;

  cn_fp32_add #(
      .SUBNORMALS(1'b1)
  ) u_bias (
      .clk            (clk),
      .a              (psum),
      .b              (flush_subnormal(param.bias)),
      .sum            (bias_sum),
      .sum_exponent   (bias_exponent),
      .sum_significand(bias_significand)
  );

  always_comb begin
    biased.sign = bias_sum[31];
    biased.nan = bias_sum[30:23] == '1 && bias_sum[22:0] != '0;
    biased.infinite = bias_sum[30:23] == '1 && bias_sum[22:0] == '0;
    biased.zero = bias_sum[30:23] != '1 && bias_significand == '0;
    biased.exponent = bias_exponent;
    biased.significand = bias_significand;
  end

  always_ff @(posedge clk) begin
    if (in_valid) scale_0 <= flush_subnormal({param.scale_high, param.multiplier});
    if (stage_valid[0]) scale_1 <= scale_0;
    if (stage_valid[1]) scale_2 <= scale_1;
  end

  always_ff @(posedge clk) begin
    if (stage_valid[1]) biased_3 <= biased;
  end

  // ==========================================================================
  // SCALE PARTIAL PRODUCTS
  // ==========================================================================
  logic                        sign_4;
  logic [           EXP_W-1:0] exp_4;
  logic                        nan_4;
  logic                        inf_4;
  logic                        zero_4;
  logic [HALF_SIG_W+SIG_W-1:0] part_low_4;
  logic [HALF_SIG_W+SIG_W-1:0] part_high_4;

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      logic b_zero;
      logic b_inf;
      logic [SIG_W-1:0] b_sig;
      b_zero = scale_2[30:23] == '0;
      b_inf  = scale_2[30:23] == '1;
      b_sig  = {1'b1, scale_2[22:0]};
      sign_4 <= biased_3.sign ^ scale_2[31];
      exp_4 <= biased_3.exponent + EXP_W'(scale_2[30:23]) - EXP_W'(FP32_BIAS);
      nan_4 <= biased_3.nan || (b_inf && scale_2[22:0] != '0) || (biased_3.infinite && b_zero)
          || (biased_3.zero && b_inf);
      inf_4 <= biased_3.infinite || b_inf;
      zero_4 <= biased_3.zero || b_zero;
      part_low_4 <= biased_3.significand * b_sig[HALF_SIG_W-1:0];
      part_high_4 <= biased_3.significand * b_sig[SIG_W-1:HALF_SIG_W];
    end
  end

  // ==========================================================================
  // SCALE PRODUCT
  // ==========================================================================
  logic                 sign_5;
  logic [    EXP_W-1:0] exp_5;
  logic                 nan_5;
  logic                 inf_5;
  logic                 zero_5;
  logic [PRODUCT_W-1:0] product_5;

  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      sign_5 <= sign_4;
      exp_5 <= exp_4;
      nan_5 <= nan_4;
      inf_5 <= inf_4;
      zero_5 <= zero_4;
      product_5 <= {part_high_4, HALF_SIG_W'(0)} + PRODUCT_W'(part_low_4);
    end
  end

  // ==========================================================================
  // SCALE ROUNDING
  // ==========================================================================
  // A product that binary32 would round to a non-zero subnormal is kept as
  // the smallest normal of its sign. Every FP8 bound is far larger and it
  // still converts to zero, so clamp and conversion see what the subnormal
  // would give. Products at or below 2^-150 become zero, as they round there.
  logic [SIG_W-1:0] kept;
  logic             exact_power;  // the product is a power of two
  logic [EXP_W-1:0] leading_exp;  // biased exponent before rounding
  logic             guard;
  logic             sticky;
  logic [  SIG_W:0] rounded;
  logic [EXP_W-1:0] exponent;
  logic [     31:0] scaled;

  always_comb begin
    if (product_5[PRODUCT_W-1]) begin
      kept = product_5[PRODUCT_W-1-:SIG_W];
      guard = product_5[SIG_W-1];
      sticky = product_5[SIG_W-2:0] != '0;
      exact_power = product_5[PRODUCT_W-2:0] == '0;
      exponent = exp_5 + 1'b1;
    end else begin
      kept = product_5[PRODUCT_W-2-:SIG_W];
      guard = product_5[SIG_W-2];
      sticky = product_5[SIG_W-3:0] != '0;
      exact_power = product_5[PRODUCT_W-3:0] == '0;
      exponent = exp_5;
    end
    leading_exp = exponent;
    rounded = {1'b0, kept} + (SIG_W + 1)'(guard && (sticky || kept[0]));
    if (rounded[SIG_W]) exponent = exponent + 1'b1;

    if (nan_5) scaled = QUIET_NAN;
    else if (inf_5) scaled = {sign_5, 8'hFF, 23'd0};
    else if (zero_5) scaled = {sign_5, 31'd0};
    else if ($signed(exponent) >= 255) scaled = {sign_5, 8'hFF, 23'd0};
    else if ($signed(leading_exp) < -23 || ($signed(leading_exp) == -23 && exact_power)) scaled = {sign_5, 31'd0};
    else if ($signed(exponent) <= 0) scaled = {sign_5, 8'h01, 23'd0};
    else scaled = {sign_5, exponent[7:0], rounded[SIG_W-2:0]};
  end

  logic [31:0] scaled_6;

  always_ff @(posedge clk) begin
    if (stage_valid[4]) scaled_6 <= scaled;
  end

  // ==========================================================================
  // CLAMP AND CONVERSION
  // ==========================================================================
  function automatic logic is_nan(input logic [30:0] value);
    return value[30:23] == '1 && value[22:0] != '0;
  endfunction

  // value order with -0 equal to +0, false when either side is NaN
  function automatic logic less_than(input logic [31:0] a, input logic [31:0] b);
    if (is_nan(a[30:0]) || is_nan(b[30:0])) return 1'b0;
    if (a[30:0] == '0 && b[30:0] == '0) return 1'b0;
    if (a[31] != b[31]) return a[31];
    if (a[31]) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction

  logic [       31:0] clamped;
  logic [  EXP_W-1:0] unbiased;
  logic [  EXP_W-1:0] min_exp;
  logic [  EXP_W-1:0] below_min;
  logic [  EXP_W-1:0] shift;
  logic [2*SIG_W-1:0] wide;
  logic [ CODE_W-1:0] code;
  logic               code_guard;
  logic               code_sticky;
  logic [ CODE_W-1:0] code_rounded;
  logic [        6:0] largest;
  logic [        1:0] fraction_bits;
  logic [        7:0] converted;

  always_comb begin
    clamped = scaled_6;
    if (less_than(clamped, clamp_low)) clamped = clamp_low;
    if (less_than(clamp_high, clamped)) clamped = clamp_high;

    // E4M3 keeps 3 fraction bits above exponent -6, E5M2 2 above -14
    fraction_bits = e5m2 ? 2'd2 : 2'd3;
    min_exp = e5m2 ? -EXP_W'(14) : -EXP_W'(6);
    largest = e5m2 ? 7'h7B : 7'h7E;
    unbiased = EXP_W'(clamped[30:23]) - EXP_W'(FP32_BIAS);
    below_min = $signed(unbiased) < $signed(min_exp) ? min_exp - unbiased : '0;
    shift = EXP_W'(SIG_W - 1) - EXP_W'(fraction_bits) + below_min;
    if (below_min > EXP_W'(SIG_W) || shift > EXP_W'(SIG_W + 1)) shift = EXP_W'(SIG_W + 1);

    // the leading one lands on the exponent field's lowest bit for normals
    wide = {{1'b1, clamped[22:0]}, SIG_W'(0)} >> shift;
    code = CODE_W'(wide[2*SIG_W-1:SIG_W]);
    if ($signed(unbiased) >= $signed(min_exp)) begin
      code = code + ((CODE_W'(unbiased - min_exp)) << fraction_bits);
    end
    code_guard   = wide[SIG_W-1];
    code_sticky  = wide[SIG_W-2:0] != '0;
    code_rounded = code + CODE_W'(code_guard && (code_sticky || code[0]));

    if (is_nan(clamped[30:0])) begin
      converted = FP8_NAN;
    end else if (clamped[30:23] == '1 || $signed(
            unbiased
        ) > EXP_W'(16) || code_rounded > CODE_W'(largest)) begin
      converted = {clamped[31], largest};
    end else if (clamped[30:23] == '0) begin
      converted = {clamped[31], 7'd0};
    end else begin
      converted = {clamped[31], code_rounded[6:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[5]) result <= converted;
  end

endmodule
