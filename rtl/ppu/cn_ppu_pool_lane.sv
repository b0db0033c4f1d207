// One byte lane of the pooling pass: running maximum or sum of a window and its pooled byte.
module cn_ppu_pool_lane
  import cn_ppu_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       flush,
    input  logic       in_valid,    // one window element, padded or read
    input  logic       in_first,
    input  logic       in_last,
    input  logic       in_read,     // not padded
    input  logic       in_final,    // passed through with the pooled byte
    input  logic [7:0] in_byte,
    input  logic       float_mode,
    input  logic       e5m2,
    input  logic       average,
    input  logic       count_pad,
    input  logic       window3,
    input  logic [7:0] zero_point,
    output logic       out_valid,
    output logic       out_final,
    output logic [7:0] out_byte
);

  localparam int unsigned SUM_W = 37;  // nine E5M2 values in units of 2^-16
  localparam int unsigned RECIPROCAL_W = 16;
  localparam int unsigned RECIPROCAL_SHIFT = 15;
  localparam int unsigned PRODUCT_W = SUM_W + RECIPROCAL_W + 1;
  localparam int unsigned MAGNITUDE_W = PRODUCT_W - 1;
  localparam int unsigned LEAD_W = $clog2(MAGNITUDE_W);
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned CODE_W = 10;
  localparam int unsigned E4M3_UNIT_SHIFT = 7;  // E4M3 steps of 2^-9 as units of 2^-16
  // leading-one positions of the smallest normal, the value carrying 2^-31 per unit
  localparam int unsigned E4M3_MIN_LEAD = 25;
  localparam int unsigned E5M2_MIN_LEAD = 17;

  // R[n] = round(2^15 / n), R[0] unused
  function automatic logic [RECIPROCAL_W-1:0] reciprocal(input logic [COUNT_W-1:0] n);
    case (n)
      4'd1: return 16'd32768;
      4'd2: return 16'd16384;
      4'd3: return 16'd10923;
      4'd4: return 16'd8192;
      4'd5: return 16'd6554;
      4'd6: return 16'd5461;
      4'd7: return 16'd4681;
      4'd8: return 16'd4096;
      4'd9: return 16'd3641;
      default: return 16'd0;
    endcase
  endfunction

  // exact magnitude of an FP8 byte in units of 2^-16
  function automatic logic [SUM_W-1:0] fp8_units(input logic [6:0] code, input logic is_e5m2);
    logic [4:0] field;
    logic [2:0] fraction;
    logic [SUM_W-1:0] significand;
    if (is_e5m2) begin
      field = code[6:2];
      fraction = {1'b0, code[1:0]};
      significand = SUM_W'({field != '0, code[1:0]});
    end else begin
      field = {1'b0, code[6:3]};
      fraction = code[2:0];
      significand = SUM_W'({field != '0, code[2:0]}) << E4M3_UNIT_SHIFT;
    end
    if (field == '0) return is_e5m2 ? SUM_W'(fraction) : SUM_W'(fraction) << E4M3_UNIT_SHIFT;
    return significand << (field - 1'b1);
  endfunction

  // ==========================================================================
  // DECODE
  // ==========================================================================
  logic                    decode_valid;
  logic                    decode_first;
  logic                    decode_last;
  logic                    decode_read;
  logic                    decode_final;
  logic        [      7:0] decode_byte;
  logic signed [      8:0] decode_key;
  logic signed [SUM_W-1:0] decode_value;
  logic                    decode_nan;
  logic                    decode_pos_inf;
  logic                    decode_neg_inf;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) decode_valid <= 1'b0;
    else decode_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      logic nan;
      logic infinite;
      logic [SUM_W-1:0] magnitude;
      nan = e5m2 ? in_byte[6:2] == 5'h1F && in_byte[1:0] != '0 : in_byte[6:0] == 7'h7F;
      infinite = e5m2 && in_byte[6:0] == 7'h7C;
      magnitude = (nan || infinite) ? '0 : fp8_units(in_byte[6:0], e5m2);
      decode_first <= in_first;
      decode_last  <= in_last;
      decode_read  <= in_read;
      decode_final <= in_final;
      decode_byte  <= in_byte;
      if (float_mode) begin
        // sign and magnitude, so -0 and +0 share a key and the first one met stays
        decode_key   <= in_byte[7] ? -$signed({2'b00, in_byte[6:0]}) : $signed({2'b00, in_byte[6:0]});
        decode_value <= in_byte[7] ? -$signed(magnitude) : $signed(magnitude);
      end else begin
        decode_key   <= $signed({in_byte[7], in_byte});
        decode_value <= SUM_W'($signed(in_byte)) - SUM_W'($signed(zero_point));
      end
      decode_nan <= float_mode && nan;
      decode_pos_inf <= float_mode && infinite && !in_byte[7];
      decode_neg_inf <= float_mode && infinite && in_byte[7];
    end
  end

  // ==========================================================================
  // ACCUMULATE
  // ==========================================================================
  logic                      acc_seen;  // an element was read
  logic        [        7:0] acc_best;
  logic signed [        8:0] acc_key;
  logic signed [  SUM_W-1:0] acc_sum;
  logic        [COUNT_W-1:0] acc_count;
  logic                      acc_nan;
  logic                      acc_pos_inf;
  logic                      acc_neg_inf;

  logic                      next_seen;
  logic        [        7:0] next_best;
  logic signed [        8:0] next_key;
  logic signed [  SUM_W-1:0] next_sum;
  logic        [COUNT_W-1:0] next_count;
  logic                      next_nan;
  logic                      next_pos_inf;
  logic                      next_neg_inf;

  always_comb begin
    next_seen = decode_first ? 1'b0 : acc_seen;
    next_best = acc_best;
    next_key = acc_key;
    next_sum = decode_first ? '0 : acc_sum;
    next_count = decode_first ? '0 : acc_count;
    next_nan = decode_first ? 1'b0 : acc_nan;
    next_pos_inf = decode_first ? 1'b0 : acc_pos_inf;
    next_neg_inf = decode_first ? 1'b0 : acc_neg_inf;
    if (decode_read) begin
      if (!next_seen || decode_key > next_key) begin
        next_best = decode_byte;
        next_key  = decode_key;
      end
      next_seen = 1'b1;
      next_sum = next_sum + decode_value;
      next_count = next_count + 1'b1;
      next_nan = next_nan || decode_nan;
      next_pos_inf = next_pos_inf || decode_pos_inf;
      next_neg_inf = next_neg_inf || decode_neg_inf;
    end
  end

  always_ff @(posedge clk) begin
    if (decode_valid) begin
      acc_seen <= next_seen;
      acc_best <= next_best;
      acc_key <= next_key;
      acc_sum <= next_sum;
      acc_count <= next_count;
      acc_nan <= next_nan;
      acc_pos_inf <= next_pos_inf;
      acc_neg_inf <= next_neg_inf;
    end
  end

  // WINDOW RESULT
  logic                      window_valid;
  logic                      window_final;
  logic                      window_seen;
  logic        [        7:0] window_best;
  logic signed [  SUM_W-1:0] window_sum;
  logic        [COUNT_W-1:0] window_count;
  logic                      window_nan;
  logic                      window_pos_inf;
  logic                      window_neg_inf;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) window_valid <= 1'b0;
    else window_valid <= decode_valid && decode_last;
  end

  always_ff @(posedge clk) begin
    if (decode_valid && decode_last) begin
      window_final <= decode_final;
      window_seen <= next_seen;
      window_best <= next_best;
      window_sum <= next_sum;
      window_count <= next_count;
      window_nan <= next_nan;
      window_pos_inf <= next_pos_inf;
      window_neg_inf <= next_neg_inf;
    end
  end

  // ==========================================================================
  // SCALE
  // ==========================================================================
  logic        [  COUNT_W-1:0] divisor;
  logic                        scale_valid;
  logic                        scale_final;
  logic signed [PRODUCT_W-1:0] scale_product;
  logic        [          7:0] scale_special;  // the result when it does not come from the sum
  logic                        scale_use_special;

  assign divisor = count_pad ? (window3 ? 4'd9 : 4'd4) : window_count;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) scale_valid <= 1'b0;
    else scale_valid <= window_valid;
  end

  always_ff @(posedge clk) begin
    if (window_valid) begin
      scale_final <= window_final;
      scale_product <= PRODUCT_W'($signed(window_sum) * $signed({1'b0, reciprocal(divisor)}));
      scale_use_special <= 1'b1;
      if (!average) scale_special <= !window_seen ? 8'h00 : window_nan ? 8'h7F : window_best;
      else if (float_mode && (window_nan || (window_pos_inf && window_neg_inf))) scale_special <= 8'h7F;
      else if (float_mode && window_pos_inf) scale_special <= 8'h7B;
      else if (float_mode && window_neg_inf) scale_special <= 8'hFB;
      else scale_use_special <= 1'b0;
    end
  end

  // ==========================================================================
  // ROUND
  // ==========================================================================
  // The integer average is finished here. The FP8 average goes on as a
  // magnitude in units of 2^-31.
  logic                   round_valid;
  logic                   round_final;
  logic [            7:0] round_special;
  logic                   round_use_special;
  logic [            7:0] round_int;
  logic                   round_negative;
  logic [MAGNITUDE_W-1:0] round_magnitude;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) round_valid <= 1'b0;
    else round_valid <= scale_valid;
  end

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      logic signed [PRODUCT_W-1:0] floor_value;
      logic [RECIPROCAL_SHIFT-1:0] below;
      logic round_up;
      logic signed [PRODUCT_W-1:0] rounded;
      floor_value = scale_product >>> RECIPROCAL_SHIFT;
      below = scale_product[RECIPROCAL_SHIFT-1:0];
      round_up = below[RECIPROCAL_SHIFT-1] && (below[RECIPROCAL_SHIFT-2:0] != '0 || floor_value[0]);
      rounded = floor_value + PRODUCT_W'(round_up) + PRODUCT_W'($signed(zero_point));
      if (rounded > 127) round_int <= 8'h7F;
      else if (rounded < -128) round_int <= 8'h80;
      else round_int <= rounded[7:0];
      round_final <= scale_final;
      round_special <= scale_special;
      round_use_special <= scale_use_special || !float_mode;
      round_negative <= scale_product < 0;
      round_magnitude <= MAGNITUDE_W'(scale_product < 0 ? -scale_product : scale_product);
    end
  end

  // ==========================================================================
  // FP8 CONVERSION
  // ==========================================================================
  // LEADING ONE
  logic                   lead_valid;
  logic                   lead_final;
  logic [            7:0] lead_result;  // integer or special result
  logic                   lead_use_result;
  logic                   lead_negative;
  logic [MAGNITUDE_W-1:0] lead_magnitude;
  logic [     LEAD_W-1:0] lead_position;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) lead_valid <= 1'b0;
    else lead_valid <= round_valid;
  end

  always_ff @(posedge clk) begin
    if (round_valid) begin
      logic [LEAD_W-1:0] position;
      position = '0;
      for (int k = 0; k < MAGNITUDE_W; k++) begin
        if (round_magnitude[k]) position = LEAD_W'(k);
      end
      lead_position <= position;
      lead_final <= round_final;
      lead_result <= !float_mode && average ? round_int : round_special;
      lead_use_result <= round_use_special;
      lead_negative <= round_negative;
      lead_magnitude <= round_magnitude;
    end
  end

  // SHIFT
  // The step of the result sits f bits below its leading one, and never below
  // the subnormal step, so one right shift gives the code and its round bits.
  logic              shift_valid;
  logic              shift_final;
  logic [       7:0] shift_result;
  logic              shift_use_result;
  logic              shift_negative;
  logic [CODE_W-1:0] shift_code;
  logic              shift_round_up;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) shift_valid <= 1'b0;
    else shift_valid <= lead_valid;
  end

  always_ff @(posedge clk) begin
    if (lead_valid) begin
      logic [LEAD_W-1:0] min_lead;
      logic [LEAD_W-1:0] top;
      logic [LEAD_W-1:0] step;
      logic [CODE_W-1:0] kept;
      logic [MAGNITUDE_W-1:0] below_mask;
      logic [CODE_W-1:0] code;
      logic guard;
      logic sticky;
      min_lead = e5m2 ? LEAD_W'(E5M2_MIN_LEAD) : LEAD_W'(E4M3_MIN_LEAD);
      top = lead_position > min_lead ? lead_position : min_lead;
      step = top - (e5m2 ? LEAD_W'(2) : LEAD_W'(3));
      kept = CODE_W'(lead_magnitude >> step);
      below_mask = (MAGNITUDE_W'(1) << (step - 1'b1)) - 1'b1;
      guard = lead_magnitude[step-1'b1];
      sticky = (lead_magnitude & below_mask) != '0;
      code = kept + (CODE_W'(top - min_lead) << (e5m2 ? 2 : 3));
      shift_code <= code;
      shift_round_up <= guard && (sticky || code[0]);
      shift_final <= lead_final;
      shift_result <= lead_result;
      shift_use_result <= lead_use_result;
      shift_negative <= lead_negative;
    end
  end

  // PACK
  always_ff @(posedge clk) begin
    if (!rst_n || flush) out_valid <= 1'b0;
    else out_valid <= shift_valid;
  end

  always_ff @(posedge clk) begin
    if (shift_valid) begin
      logic [CODE_W-1:0] rounded;
      logic [CODE_W-1:0] largest;
      largest = e5m2 ? CODE_W'(8'h7B) : CODE_W'(8'h7E);
      rounded = shift_code + CODE_W'(shift_round_up);
      if (rounded > largest) rounded = largest;
      out_final <= shift_final;
      out_byte  <= shift_use_result ? shift_result : {shift_negative, rounded[6:0]};
    end
  end

endmodule
