module tb_mac;
  import cn_pkg::*;

  localparam int unsigned LANE_W = PSUM_WORD_W / LANES;
  localparam int unsigned RANDOM_VECTORS = 20000;

  typedef struct {
    logic [NOC_ENTRY_W-1:0] iact;
    logic [NOC_ENTRY_W-1:0] weight;
    logic [2:0]             iact_byte;
    logic                   elementwise;
    logic                   init;
    logic [PSUM_WORD_W-1:0] old;
  } vector_t;

  logic                          clk;
  logic                          elementwise;
  logic                          mul_valid;
  logic        [NOC_ENTRY_W-1:0] iact;
  logic        [            2:0] iact_byte;
  logic        [NOC_ENTRY_W-1:0] weight;
  logic                          acc_valid;
  logic                          acc_init;
  logic        [PSUM_WORD_W-1:0] psum_old;
  logic        [PSUM_WORD_W-1:0] psum_new;
  logic                          rst_n;
  logic    [2*PSUM_WORD_W-1:0]   psum_new_pair;

  int                            passed;
  int                            failed;
  int unsigned                   seed;
  vector_t                       vectors     [$];

  cn_mac u_mac (
      .clk        (clk),
      .rst_n      (rst_n),
      .mode       (MAC_INT8),
      .elementwise(elementwise),
      .mul_valid  (mul_valid),
      .iact       (iact),
      .iact_byte  (iact_byte),
      .weight     (weight),
      .acc_valid  (acc_valid),
      .acc_init   (acc_init),
      .psum_old   ({PSUM_WORD_W'(0), psum_old}),
      .psum_new   (psum_new_pair)
  );

  assign psum_new = psum_new_pair[PSUM_WORD_W-1:0];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // REFERENCE
  function automatic logic [PSUM_WORD_W-1:0] expected(input vector_t v);
    logic [PSUM_WORD_W-1:0] result;
    for (int i = 0; i < LANES; i++) begin
      int x;
      int w;
      int product;
      x = v.elementwise ? int'($signed(v.iact[8*i+:8])) : int'($signed(v.iact[8*v.iact_byte+:8]));
      w = int'($signed(v.weight[8*i+:8]));
      product = x * w;
      result[LANE_W*i+:LANE_W] = v.init ? product : v.old[LANE_W*i+:LANE_W] + product;
    end
    return result;
  endfunction

  function automatic logic [31:0] random_lane();
    case ($urandom_range(
        0, 5
    ))
      0: return 32'h7FFF_FFFF - $urandom_range(0, 20000);
      1: return 32'h8000_0000 + $urandom_range(0, 20000);
      2: return 32'hFFFF_FFFF - $urandom_range(0, 20000);
      3: return $urandom_range(0, 20000);
      default: return $urandom;
    endcase
  endfunction

  function automatic logic [7:0] random_byte();
    case ($urandom_range(
        0, 7
    ))
      0: return 8'h80;
      1: return 8'h7F;
      2: return 8'h00;
      3: return 8'hFF;
      default: return 8'($urandom);
    endcase
  endfunction

  function automatic vector_t random_vector();
    vector_t v;
    for (int i = 0; i < LANES; i++) begin
      v.iact[8*i+:8] = random_byte();
      v.weight[8*i+:8] = random_byte();
      v.old[LANE_W*i+:LANE_W] = random_lane();
    end
    v.iact_byte = 3'($urandom);
    v.elementwise = 1'($urandom);
    v.init = ($urandom_range(0, 3) == 0);
    return v;
  endfunction

  function automatic vector_t corner_vector(input logic [7:0] x, input logic [7:0] w, input logic [31:0] old,
                                            input logic init, input logic elementwise_mode);
    vector_t v;
    v.iact = {LANES{x}};
    v.weight = {LANES{w}};
    v.old = {LANES{old}};
    v.iact_byte = 3'($urandom);
    v.elementwise = elementwise_mode;
    v.init = init;
    return v;
  endfunction

  // DRIVER AND CHECK
  // A vector enters the multiply stage in one cycle and the accumulate stage
  // in the next, and its sum is read after that edge. Gaps between vectors
  // check that idle stages hold their registers.
  task automatic run_vectors();
    vector_t in_acc;
    vector_t in_out;
    logic have_acc;
    logic have_out;
    logic [PSUM_WORD_W-1:0] held;
    have_acc = 1'b0;
    have_out = 1'b0;
    while (vectors.size() > 0 || have_acc || have_out) begin
      logic issue;
      vector_t v;
      issue = vectors.size() > 0 && $urandom_range(0, 4) != 0;
      if (issue) v = vectors.pop_front();
      @(negedge clk);
      mul_valid = issue;
      if (issue) begin
        iact = v.iact;
        weight = v.weight;
        iact_byte = v.iact_byte;
        elementwise = v.elementwise;
      end else begin
        iact = {$urandom, $urandom};
        weight = {$urandom, $urandom};
        iact_byte = 3'($urandom);
      end
      acc_valid = have_acc;
      acc_init = have_acc ? in_acc.init : 1'($urandom);
      psum_old = have_acc ? in_acc.old : {8{$urandom}};
      held = psum_new;
      @(posedge clk);
      #1;
      if (have_acc) begin
        if (psum_new === expected(in_acc)) begin
          passed++;
        end else begin
          failed++;
          $display("FAIL sum: iact %h weight %h byte %0d elementwise %0b init %0b old %h got %h expected %h",
                   in_acc.iact, in_acc.weight, in_acc.iact_byte, in_acc.elementwise, in_acc.init, in_acc.old, psum_new,
                   expected(in_acc));
          if ($test$plusargs("stop_on_fail")) begin
            $display("%0d passed, %0d failed", passed, failed);
            $finish;
          end
        end
      end else if (have_out) begin
        if (psum_new === held) passed++;
        else begin
          failed++;
          $display("FAIL idle accumulate stage changed its sum");
          if ($test$plusargs("stop_on_fail")) begin
            $display("%0d passed, %0d failed", passed, failed);
            $finish;
          end
        end
      end
      have_out = have_acc;
      have_acc = issue;
      if (issue) in_acc = v;
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mul_valid = 1'b0;
    acc_valid = 1'b0;
    acc_init = 1'b0;
    elementwise = 1'b0;
    iact = '0;
    weight = '0;
    iact_byte = '0;
    psum_old = '0;
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    // CORNERS
    for (int mode = 0; mode < 2; mode++) begin
      vectors.push_back(corner_vector(8'h80, 8'h80, 32'd0, 1'b1, 1'(mode)));
      vectors.push_back(corner_vector(8'h80, 8'h7F, 32'd0, 1'b1, 1'(mode)));
      vectors.push_back(corner_vector(8'h7F, 8'h80, 32'd5, 1'b0, 1'(mode)));
      vectors.push_back(corner_vector(8'h00, 8'h80, 32'h1234_5678, 1'b0, 1'(mode)));
      vectors.push_back(corner_vector(8'h80, 8'h00, 32'h1234_5678, 1'b1, 1'(mode)));
      vectors.push_back(corner_vector(8'h80, 8'h80, 32'h7FFF_FFFF, 1'b0, 1'(mode)));
      vectors.push_back(corner_vector(8'h80, 8'h7F, 32'h8000_0000, 1'b0, 1'(mode)));
      vectors.push_back(corner_vector(8'hFF, 8'hFF, 32'hFFFF_FFFF, 1'b0, 1'(mode)));
    end
    run_vectors();

    // BYTE SELECT
    // Distinct bytes show which iact byte each lane used.
    for (int b = 0; b < 8; b++) begin
      vector_t v;
      v = random_vector();
      v.iact = 64'h0807_0605_0403_0201;
      v.weight = 64'h1112_1314_1516_1718;
      v.iact_byte = 3'(b);
      v.elementwise = 1'b0;
      v.init = 1'b1;
      vectors.push_back(v);
      v.elementwise = 1'b1;
      vectors.push_back(v);
    end
    run_vectors();

    // DENSE RANDOM
    for (int n = 0; n < RANDOM_VECTORS; n++) vectors.push_back(random_vector());
    run_vectors();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
