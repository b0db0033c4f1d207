// Exact binary32 product of an E4M3 or E5M2 iact and weight.
module cn_fp8_mul (
    input  logic        e5m2,
    input  logic [ 7:0] x,        // iact
    input  logic [ 7:0] w,        // weight
    output logic [31:0] product
);

  localparam int unsigned SIG_W = 4;  // hidden bit and three fraction bits
  localparam int unsigned PRODUCT_SIG_W = 2 * SIG_W;
  localparam int unsigned EXP_W = 10;
  localparam int unsigned FP32_BIAS = 127;
  localparam int unsigned SIG_FRACTION_W = 2 * (SIG_W - 1);
  localparam logic [31:0] QUIET_NAN = 32'h7FC0_0000;

  typedef struct packed {
    logic             zero;
    logic infinite;
    logic             nan;
    logic [SIG_W-1:0] sig;
    logic [EXP_W-1:0] exp;   // unbiased, two's complement
  } operand_t;

  // E5M2 fractions get a zero third bit, so both formats share the 4 x 4 multiplier.
  function automatic operand_t decode(input logic [6:0] value, input logic is_e5m2);
    operand_t o;
    logic [4:0] field;
    o.zero = value[6:0] == '0;
    if (is_e5m2) begin
      field = value[6:2];
      o.infinite = field == 5'h1F && value[1:0] == '0;
      o.nan = field == 5'h1F && value[1:0] != '0;
      o.sig = {field != '0, value[1:0], 1'b0};
      o.exp = EXP_W'((field == '0) ? 5'd1 : field) - EXP_W'(15);
    end else begin
      field = {1'b0, value[6:3]};
      o.infinite = 1'b0;
      o.nan = value[6:0] == 7'h7F;
      o.sig = {field != '0, value[2:0]};
      o.exp = EXP_W'((field == '0) ? 5'd1 : field) - EXP_W'(7);
    end
    return o;
  endfunction

  operand_t                     a;
  operand_t                     b;
  logic                         sign;
  logic     [PRODUCT_SIG_W-1:0] sig;
  logic     [              2:0] top;  // position of the leading one
  logic     [PRODUCT_SIG_W-2:0] fraction;  // below the leading one
  logic     [              7:0] exponent;
  logic                         nan;
  logic                         infinite;

  always_comb begin
    a = decode(x[6:0], e5m2);
    b = decode(w[6:0], e5m2);
    sig = a.sig * b.sig;

    // A zero weight of either sign gives -0 even against a NaN or infinite
    // iact, so that zero weights never change a sum. The weight test only
    // gates the early flags and the sign, which keeps it off the multiplier
    // path.
    sign = (x[7] ^ w[7]) || b.zero;
    nan = (a.nan && !b.zero) || b.nan || (a.zero && b.infinite);
    infinite = (a.infinite && !b.zero) || b.infinite;

    top = '0;
    for (int k = 0; k < PRODUCT_SIG_W; k++) begin
      if (sig[k]) top = 3'(k);
    end
    fraction = (PRODUCT_SIG_W - 1)'(sig << (3'(PRODUCT_SIG_W - 1) - top));
    exponent = 8'(a.exp + b.exp + EXP_W'(top) - EXP_W'(SIG_FRACTION_W) + EXP_W'(FP32_BIAS));

    if (nan) begin
      product = QUIET_NAN;
    end else if (infinite) begin
      product = {sign, 8'hFF, 23'd0};
    end else if (a.zero || b.zero) begin
      product = {sign, 31'd0};
    end else begin
      product = {sign, exponent, fraction, 16'd0};
    end
  end

endmodule
