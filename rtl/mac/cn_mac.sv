// Eight-lane multiply-accumulate datapath of one PE.
module cn_mac
  import cn_pkg::*;
#(
    localparam int unsigned BYTE_SEL_W = $clog2(NOC_ENTRY_W / 8)
) (
    input logic clk,
    input logic elementwise,

    // MULTIPLY STAGE
    input logic                   mul_valid,
    input logic [NOC_ENTRY_W-1:0] iact,
    input logic [ BYTE_SEL_W-1:0] iact_byte,
    input logic [NOC_ENTRY_W-1:0] weight,

    // ACCUMULATE STAGE
    input  logic                   acc_valid,
    input  logic                   acc_init,
    input  logic [PSUM_WORD_W-1:0] psum_old,
    output logic [PSUM_WORD_W-1:0] psum_new
);

  localparam int unsigned OPERAND_W = 8;
  localparam int unsigned PRODUCT_W = 2 * OPERAND_W;
  localparam int unsigned ACC_W = PSUM_WORD_W / LANES;

  logic [      LANES-1:0][OPERAND_W-1:0] iact_bytes;
  logic [      LANES-1:0][OPERAND_W-1:0] weight_bytes;
  logic [      LANES-1:0][OPERAND_W-1:0] lane_iact;
  logic [      LANES-1:0][PRODUCT_W-1:0] product;
  logic [      LANES-1:0][PRODUCT_W-1:0] product_q;  // one signed product per lane
  logic [      LANES-1:0][    ACC_W-1:0] old_lanes;
  logic [      LANES-1:0][    ACC_W-1:0] sum_lanes;
  logic [PSUM_WORD_W-1:0]                sum_q;

  assign iact_bytes   = iact;
  assign weight_bytes = weight;
  assign old_lanes    = psum_old;
  assign psum_new     = sum_q;

  // OPERAND SELECT
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      lane_iact[i] = elementwise ? iact_bytes[i] : iact_bytes[iact_byte];
    end
  end

  // MULTIPLY
  // Operands are sign-extended to the product width, so the product is exact.
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      product[i] = $signed({{OPERAND_W{lane_iact[i][OPERAND_W-1]}}, lane_iact[i]}) *
          $signed({{OPERAND_W{weight_bytes[i][OPERAND_W-1]}}, weight_bytes[i]});
    end
  end

  always_ff @(posedge clk) begin
    if (mul_valid) product_q <= product;
  end

  // ACCUMULATE
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      sum_lanes[i] = {{(ACC_W - PRODUCT_W) {product_q[i][PRODUCT_W-1]}}, product_q[i]};
      if (!acc_init) sum_lanes[i] = old_lanes[i] + sum_lanes[i];
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid) sum_q <= sum_lanes;
  end

endmodule
