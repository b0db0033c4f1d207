// Multiply-accumulate datapath of one PE for the INT8, INT4-weight and FP8 modes.
module cn_mac
  import cn_pkg::*;
#(
    localparam int unsigned BYTE_SEL_W = $clog2(NOC_ENTRY_W / 8)
) (
    input logic         clk,
    input logic         rst_n,
    input cn_mac_mode_e mode,
    input logic         elementwise,

    // MULTIPLY STAGE
    input logic                   mul_valid,
    input logic [NOC_ENTRY_W-1:0] iact,
    input logic [ BYTE_SEL_W-1:0] iact_byte,
    input logic [NOC_ENTRY_W-1:0] weight,

    // ACCUMULATE STAGE
    input  logic                     acc_valid,
    input  logic                     acc_init,
    input  logic [2*PSUM_WORD_W-1:0] psum_old,   // file words 2e and 2e + 1
    output logic [2*PSUM_WORD_W-1:0] psum_new
);

  localparam int unsigned OPERAND_W = 8;
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned PRODUCT_W = 2 * OPERAND_W;
  localparam int unsigned ACC_W = PSUM_WORD_W / LANES;
  localparam int unsigned WORDS = 2;
  localparam int unsigned FLOAT_UNITS = LANES / 2;
  localparam int unsigned FLOAT_LATENCY = 2;  // adder inputs to sum
  localparam logic [ACC_W-1:0] NEGATIVE_ZERO = 32'h8000_0000;

  logic wide;  // INT4 weights, broadcast: 16 accumulators
  logic float_mode;

  assign wide = mode == MAC_INT4W && !elementwise;
  assign float_mode = mode == MAC_E4M3 || mode == MAC_E5M2;

  logic [  LANES-1:0][OPERAND_W-1:0] iact_bytes;
  logic [  LANES-1:0][OPERAND_W-1:0] weight_bytes;
  logic [2*LANES-1:0][ NIBBLE_W-1:0] weight_nibbles;
  logic [  LANES-1:0][OPERAND_W-1:0] lane_iact;

  assign iact_bytes = iact;
  assign weight_bytes = weight;
  assign weight_nibbles = weight;

  // OPERAND SELECT
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      lane_iact[i] = elementwise ? iact_bytes[i] : iact_bytes[iact_byte];
    end
  end

  // ==========================================================================
  // INTEGER MULTIPLY
  // ==========================================================================
  // Each lane forms a signed 8 x 4 product of the high nibble and an 8 x 5
  // product of the low nibble. The low nibble is unsigned in INT8, where the
  // two parts are recombined, and signed for INT4 weights.
  logic [LANES-1:0][1:0][PRODUCT_W-1:0] int_product;
  logic [LANES-1:0][1:0][PRODUCT_W-1:0] int_product_q;  // low-nibble part first

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic signed [NIBBLE_W:0] low_weight;
      logic signed [NIBBLE_W-1:0] high_weight;
      logic signed [PRODUCT_W-1:0] low_part;
      logic signed [PRODUCT_W-1:0] high_part;

      if (mode == MAC_INT4W && elementwise) begin
        low_weight = {weight_nibbles[i][NIBBLE_W-1], weight_nibbles[i]};
      end else if (mode == MAC_INT4W) begin
        low_weight = {weight_bytes[i][NIBBLE_W-1], weight_bytes[i][NIBBLE_W-1:0]};
      end else begin
        low_weight = {1'b0, weight_bytes[i][NIBBLE_W-1:0]};
      end
      high_weight = weight_bytes[i][OPERAND_W-1:NIBBLE_W];
      low_part = PRODUCT_W'($signed(lane_iact[i]) * low_weight);
      high_part = PRODUCT_W'($signed(lane_iact[i]) * high_weight);

      if (mode == MAC_INT4W) begin
        int_product[i][0] = low_part;
        int_product[i][1] = high_part;
      end else begin
        int_product[i][0] = (high_part <<< NIBBLE_W) + low_part;
        int_product[i][1] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mul_valid && !float_mode) int_product_q <= int_product;
  end

  // ==========================================================================
  // INTEGER ACCUMULATE
  // ==========================================================================
  // With INT4 weights lane i feeds accumulators 2i and 2i + 1, which are lanes
  // 2i mod 8 and 2i mod 8 + 1 of word i / 4.
  logic [WORDS-1:0][LANES-1:0][ACC_W-1:0] old_lanes;
  logic [WORDS-1:0][LANES-1:0][ACC_W-1:0] sum_lanes;
  logic [WORDS-1:0][LANES-1:0][ACC_W-1:0] sum_q;

  assign old_lanes = psum_old;

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      for (int j = 0; j < LANES; j++) begin
        logic [PRODUCT_W-1:0] addend;
        if (wide) addend = int_product_q[(LANES*w+j)/2][j%2];
        else if (w == 0) addend = int_product_q[j][0];
        else addend = '0;
        sum_lanes[w][j] = {{(ACC_W - PRODUCT_W) {addend[PRODUCT_W-1]}}, addend};
        if (!acc_init) sum_lanes[w][j] = old_lanes[w][j] + sum_lanes[w][j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid && !float_mode) sum_q <= sum_lanes;
  end

  // ==========================================================================
  // FLOAT MULTIPLY
  // ==========================================================================
  // Four units take lanes 0 to 3 in the mul_valid cycle and lanes 4 to 7 in
  // the next one. The upper operands are captured first because the iact
  // byte select is only valid in the mul_valid cycle.
  logic                                  float_second;
  logic [FLOAT_UNITS-1:0][OPERAND_W-1:0] upper_iact_q;
  logic [FLOAT_UNITS-1:0][OPERAND_W-1:0] upper_weight_q;
  logic [FLOAT_UNITS-1:0][OPERAND_W-1:0] unit_iact;
  logic [FLOAT_UNITS-1:0][OPERAND_W-1:0] unit_weight;
  logic [FLOAT_UNITS-1:0][    ACC_W-1:0] float_product;
  logic [FLOAT_UNITS-1:0][    ACC_W-1:0] float_product_q;
  logic                                  float_first;

  assign float_first = mul_valid && float_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) float_second <= 1'b0;
    else float_second <= float_first;
  end

  always_ff @(posedge clk) begin
    if (float_first) begin
      for (int u = 0; u < FLOAT_UNITS; u++) begin
        upper_iact_q[u]   <= lane_iact[FLOAT_UNITS+u];
        upper_weight_q[u] <= weight_bytes[FLOAT_UNITS+u];
      end
    end
  end

  always_comb begin
    for (int u = 0; u < FLOAT_UNITS; u++) begin
      unit_iact[u]   = float_second ? upper_iact_q[u] : lane_iact[u];
      unit_weight[u] = float_second ? upper_weight_q[u] : weight_bytes[u];
    end
  end

  for (genvar u = 0; u < FLOAT_UNITS; u++) begin : g_multiply
    cn_fp8_mul u_mul (
        .e5m2   (mode == MAC_E5M2),
        .x      (unit_iact[u]),
        .w      (unit_weight[u]),
        .product(float_product[u])
    );
  end

  always_ff @(posedge clk) begin
    if (float_first || float_second) float_product_q <= float_product;
  end

  // ==========================================================================
  // FLOAT ACCUMULATE
  // ==========================================================================
  // An init step adds its product to -0, which returns the product exactly,
  // negative zero included.
  logic                                add_first;
  logic                                add_second;
  logic                                init_second;
  logic [FLOAT_LATENCY-1:0]            first_done;
  logic [FLOAT_LATENCY-1:0]            second_done;
  logic [  FLOAT_UNITS-1:0][ACC_W-1:0] adder_old;
  logic [  FLOAT_UNITS-1:0][ACC_W-1:0] adder_sum;
  logic [        LANES-1:0][ACC_W-1:0] float_word_q;

  assign add_first = acc_valid && float_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_second  <= 1'b0;
      first_done  <= '0;
      second_done <= '0;
    end else begin
      add_second  <= add_first;
      first_done  <= {first_done[FLOAT_LATENCY-2:0], add_first};
      second_done <= {second_done[FLOAT_LATENCY-2:0], add_second};
    end
  end

  always_ff @(posedge clk) begin
    if (add_first) init_second <= acc_init;
  end

  always_comb begin
    for (int u = 0; u < FLOAT_UNITS; u++) begin
      if (add_second) adder_old[u] = init_second ? NEGATIVE_ZERO : old_lanes[0][FLOAT_UNITS+u];
      else adder_old[u] = acc_init ? NEGATIVE_ZERO : old_lanes[0][u];
    end
  end

  for (genvar u = 0; u < FLOAT_UNITS; u++) begin : g_float
    /* verilator lint_off PINCONNECTEMPTY */
    cn_fp32_add u_add (
        .clk            (clk),
        .a              (adder_old[u]),
        .b              (float_product_q[u]),
        .sum            (adder_sum[u]),
        .sum_exponent   (),
        .sum_significand()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < FLOAT_UNITS; u++) begin
      if (first_done[FLOAT_LATENCY-1]) float_word_q[u] <= adder_sum[u];
      if (second_done[FLOAT_LATENCY-1]) float_word_q[FLOAT_UNITS+u] <= adder_sum[u];
    end
  end

  // RESULT
  assign psum_new = float_mode ? {PSUM_WORD_W'(0), float_word_q} : sum_q;

endmodule
