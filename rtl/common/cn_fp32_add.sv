// Binary32 adder with round to nearest even over three stages, the last one combinational.
module cn_fp32_add #(
    parameter bit SUBNORMALS = 1'b0  // keep subnormal operands instead of flushing them
) (
    input  logic        clk,
    input  logic [31:0] a,               // first stage
    input  logic [31:0] b,
    output logic [31:0] sum,             // two cycles after a and b
    output logic [ 9:0] sum_exponent,    // signed, biased as in binary32
    output logic [23:0] sum_significand  // leading one at bit 23, zero for a zero sum
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned EXT_W = SIG_W + 3;  // guard, round and sticky
  localparam int unsigned SUM_W = EXT_W + 1;
  localparam int unsigned LZ_W = $clog2(EXT_W);
  localparam int unsigned SHIFT_LIMIT = EXT_W - 1;  // larger distances leave only sticky
  localparam int unsigned WORK_EXP_W = EXP_W + 2;
  localparam logic [31:0] QUIET_NAN = 32'h7FC0_0000;

  // ==========================================================================
  // ALIGN
  // ==========================================================================
  // Without SUBNORMALS an input with a zero exponent field is taken as zero,
  // because the psum datapaths never produce subnormal values. With it, a
  // subnormal operand has exponent 1 and no hidden bit.
  function automatic logic [EXP_W-1:0] effective_exp(input logic [EXP_W-1:0] field);
    return SUBNORMALS && field == '0 ? EXP_W'(1) : field;
  endfunction

  logic               a_zero;
  logic               b_zero;
  logic               a_inf;
  logic               b_inf;
  logic               a_nan;
  logic               b_nan;
  logic [       30:0] a_mag;
  logic [       30:0] b_mag;
  logic               swap;
  logic [       31:0] larger;
  logic [       30:0] smaller;
  logic [  EXP_W-1:0] distance;
  logic [  SIG_W-1:0] smaller_sig;
  logic [2*EXT_W-1:0] smaller_wide;
  logic [  EXT_W-1:0] aligned;

  always_comb begin
    a_zero = !SUBNORMALS && a[30:23] == '0;
    b_zero = !SUBNORMALS && b[30:23] == '0;
    a_inf = a[30:23] == '1 && a[22:0] == '0;
    b_inf = b[30:23] == '1 && b[22:0] == '0;
    a_nan = a[30:23] == '1 && a[22:0] != '0;
    b_nan = b[30:23] == '1 && b[22:0] != '0;
    a_mag = a_zero ? '0 : a[30:0];
    b_mag = b_zero ? '0 : b[30:0];
    swap = b_mag > a_mag;
    larger = swap ? {b[31], b_mag} : {a[31], a_mag};
    smaller = swap ? a_mag : b_mag;
    distance = effective_exp(larger[30:23]) - effective_exp(smaller[30:23]);
    smaller_sig = {smaller[30:23] != '0, smaller[22:0]};
    smaller_wide = {smaller_sig, 3'b000, EXT_W'(0)} >> distance;
    if (distance > EXP_W'(SHIFT_LIMIT)) begin
      aligned = {{(EXT_W - 1) {1'b0}}, smaller_sig != '0};
    end else begin
      aligned = {
        smaller_wide[2*EXT_W-1:EXT_W+1], smaller_wide[EXT_W] | (smaller_wide[EXT_W-1:0] != '0)
      };
    end
  end

  logic             larger_sign_1;
  logic [EXP_W-1:0] larger_exp_1;
  logic [SIG_W-1:0] larger_sig_1;
  logic [EXT_W-1:0] aligned_1;
  logic             subtract_1;
  logic             nan_1;
  logic             inf_1;
  logic             inf_sign_1;

  always_ff @(posedge clk) begin
    larger_sign_1 <= larger[31];
    larger_exp_1 <= effective_exp(larger[30:23]);
    larger_sig_1 <= {larger[30:23] != '0, larger[22:0]};
    aligned_1 <= aligned;
    subtract_1 <= a[31] ^ b[31];
    nan_1 <= a_nan || b_nan || (a_inf && b_inf && a[31] != b[31]);
    inf_1 <= a_inf || b_inf;
    inf_sign_1 <= a_inf ? a[31] : b[31];
  end

  // ==========================================================================
  // ADD
  // ==========================================================================
  // The smaller magnitude is on the right, so a difference is never negative.
  logic [SUM_W-1:0] total;

  always_comb begin
    if (subtract_1) total = {1'b0, larger_sig_1, 3'b000} - {1'b0, aligned_1};
    else total = {1'b0, larger_sig_1, 3'b000} + {1'b0, aligned_1};
  end

  logic             larger_sign_2;
  logic [EXP_W-1:0] larger_exp_2;
  logic [SUM_W-1:0] total_2;
  logic             subtract_2;
  logic             nan_2;
  logic             inf_2;
  logic             inf_sign_2;

  always_ff @(posedge clk) begin
    larger_sign_2 <= larger_sign_1;
    larger_exp_2 <= larger_exp_1;
    total_2 <= total;
    subtract_2 <= subtract_1;
    nan_2 <= nan_1;
    inf_2 <= inf_1;
    inf_sign_2 <= inf_sign_1;
  end

  // ==========================================================================
  // NORMALIZE AND ROUND
  // ==========================================================================
  // A sum below 2^-126 reads as zero on sum. With subnormal operands it is
  // a multiple of 2^-149 with at most 23 significant bits, so it is exact on
  // sum_exponent and sum_significand, normalized with an exponent of zero or
  // below.
  logic [      LZ_W-1:0] leading;
  logic [     EXT_W-1:0] shifted;
  logic [     SIG_W-1:0] kept;
  logic                  guard;
  logic                  sticky;
  logic [       SIG_W:0] rounded;
  logic [WORK_EXP_W-1:0] exponent;
  logic                  result_sign;

  always_comb begin
    leading = '0;
    for (int k = 0; k < EXT_W; k++) begin
      if (total_2[k]) leading = LZ_W'(EXT_W - 1 - k);
    end
    shifted = total_2[EXT_W-1:0] << leading;
    if (total_2[SUM_W-1]) begin
      kept = total_2[SUM_W-1:4];
      guard = total_2[3];
      sticky = total_2[2:0] != '0;
      exponent = WORK_EXP_W'(larger_exp_2) + 1'b1;
    end else begin
      kept = shifted[EXT_W-1:3];
      guard = shifted[2];
      sticky = shifted[1:0] != '0;
      exponent = WORK_EXP_W'(larger_exp_2) - WORK_EXP_W'(leading);
    end
    rounded = {1'b0, kept} + (SIG_W + 1)'(guard && (sticky || kept[0]));
    if (rounded[SIG_W]) exponent = exponent + 1'b1;
    sum_exponent = exponent;
    sum_significand = rounded[SIG_W] ? rounded[SIG_W:1] : rounded[SIG_W-1:0];

    // an exact zero is +0 unless both operands were -0
    result_sign = total_2 == '0 ? larger_sign_2 && !subtract_2 : larger_sign_2;

    if (nan_2) begin
      sum = QUIET_NAN;
    end else if (inf_2) begin
      sum = {inf_sign_2, 8'hFF, 23'd0};
    end else if (total_2 == '0 || $signed(exponent) <= 0) begin
      sum = {result_sign, 31'd0};
    end else if ($signed(exponent) >= 255) begin
      sum = {result_sign, 8'hFF, 23'd0};
    end else begin
      sum = {result_sign, exponent[EXP_W-1:0], rounded[FRAC_W-1:0]};
    end
  end

endmodule
