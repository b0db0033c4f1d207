`include "cn_stop_on_fail.svh"

module tb_fp32;

  import "DPI-C" function int unsigned tb_fp32_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned tb_fp32_add_subnormal(
    input int unsigned a,
    input int unsigned b
  );

  localparam int unsigned LATENCY = 2;  // cycles from operands to sum
  localparam int unsigned RANDOM_PAIRS = 200000;

  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] expected;
    logic [31:0] exact;  // IEEE sum for the adder with SUBNORMALS
  } pair_t;

  logic        clk;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] sum;
  logic [31:0] exact_sum;
  logic [ 9:0] exact_exponent;
  logic [23:0] exact_significand;

  /* verilator lint_off PINCONNECTEMPTY */
  cn_fp32_add u_add (
      .clk            (clk),
      .a              (a),
      .b              (b),
      .sum            (sum),
      .sum_exponent   (),
      .sum_significand()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  cn_fp32_add #(
      .SUBNORMALS(1'b1)
  ) u_exact (
      .clk            (clk),
      .a              (a),
      .b              (b),
      .sum            (exact_sum),
      .sum_exponent   (exact_exponent),
      .sum_significand(exact_significand)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // CHECK COUNTERS
  // ==========================================================================
  int passed;
  int failed;
  int class_count[string];

  task automatic check(input bit condition, input string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, message);
      `CN_STOP_ON_FAIL(passed, failed)
    end
  endtask

  // ==========================================================================
  // OPERANDS
  // ==========================================================================
  logic [31:0] edges[$];

  function automatic logic [31:0] make(input int sign, input int exponent, input logic [22:0] fraction);
    return {1'(sign), 8'(exponent), fraction};
  endfunction

  task automatic build_edges();
    for (int s = 0; s < 2; s++) begin
      edges.push_back(make(s, 0, 23'd0));  // zero
      edges.push_back(make(s, 0, 23'd1));  // subnormals
      edges.push_back(make(s, 0, 23'h40_0000));
      edges.push_back(make(s, 0, 23'h7F_FFFF));
      edges.push_back(make(s, 1, 23'd0));  // smallest normals
      edges.push_back(make(s, 1, 23'd1));
      edges.push_back(make(s, 1, 23'h7F_FFFF));
      edges.push_back(make(s, 2, 23'd0));
      edges.push_back(make(s, 2, 23'd1));
      edges.push_back(make(s, 127, 23'd0));  // one and its neighbours
      edges.push_back(make(s, 127, 23'd1));
      edges.push_back(make(s, 126, 23'h7F_FFFF));
      edges.push_back(make(s, 103, 23'd0));  // half an ulp of one
      edges.push_back(make(s, 104, 23'd0));
      edges.push_back(make(s, 103, 23'd1));
      edges.push_back(make(s, 95, 23'd0));  // 2^-32
      edges.push_back(make(s, 254, 23'h7F_FFFF));  // largest finite
      edges.push_back(make(s, 254, 23'd0));
      edges.push_back(make(s, 253, 23'h7F_FFFF));
      edges.push_back(make(s, 230, 23'd1));
      edges.push_back(make(s, 255, 23'd0));  // infinity
      edges.push_back(make(s, 255, 23'd1));  // NaNs
      edges.push_back(make(s, 255, 23'h40_0000));
      edges.push_back(make(s, 255, 23'h7F_FFFF));
    end
  endtask

  // Random operands weighted towards the cases an adder gets wrong: close
  // exponents, cancellation, ties and the ends of the range.
  function automatic pair_t random_pair();
    pair_t p;
    int    kind;
    int    distance;
    kind = $urandom_range(0, 9);
    p.a  = $urandom;
    p.b  = $urandom;
    case (kind)
      0, 1: begin
        distance   = $urandom_range(0, 3);
        p.b[30:23] = 8'(int'(p.a[30:23]) - distance);
      end
      2: begin
        p.b = {!p.a[31], p.a[30:0] ^ 31'($urandom_range(0, 3))};
      end
      3: begin
        distance   = $urandom_range(20, 30);
        p.b[30:23] = 8'(int'(p.a[30:23]) - distance);
        p.b[22:0]  = $urandom_range(0, 1) == 1 ? 23'd0 : 23'h40_0000 | 23'($urandom_range(0, 1));
      end
      4: begin
        p.a[30:23] = 8'($urandom_range(0, 3));
        p.b[30:23] = 8'($urandom_range(0, 3));
      end
      5: begin
        p.a[30:23] = 8'($urandom_range(250, 254));
        p.b[30:23] = 8'($urandom_range(250, 254));
      end
      6: begin
        p.a[30:23] = 8'($urandom_range(90, 160));
        p.b[30:23] = 8'($urandom_range(90, 160));
      end
      7: begin
        p.a = edges[$urandom_range(0, edges.size()-1)];
      end
      default: begin
      end
    endcase
    if (p.b[30:23] == 8'hFF && kind < 4) p.b[30:23] = 8'hFE;
    return p;
  endfunction

  function automatic string classify(input logic [31:0] value);
    if (value[30:23] == 8'hFF) return value[22:0] == '0 ? "infinity" : "nan";
    if (value[30:0] == '0) return "zero";
    return "finite";
  endfunction

  // With SUBNORMALS the sum port flushes a subnormal result, and the
  // exponent and significand ports give it normalized below exponent 1.
  function automatic string check_exact(input pair_t p);
    logic [ 9:0] exponent;
    logic [23:0] significand;
    logic [31:0] flushed;
    string       pair_text;
    pair_text = $sformatf("%h + %h", p.a, p.b);
    flushed = p.exact[30:23] == '0 ? {p.exact[31], 31'd0} : p.exact;
    if (exact_sum !== flushed) return $sformatf("%s gave %h, expected %h", pair_text, exact_sum, flushed);
    if (p.exact[30:23] == 8'hFF) return "";
    if (p.exact[30:0] == '0) begin
      if (exact_significand !== '0) return $sformatf("%s gave significand %h for zero", pair_text, exact_significand);
      return "";
    end
    if (p.exact[30:23] != '0) begin
      exponent = 10'(p.exact[30:23]);
      significand = {1'b1, p.exact[22:0]};
    end else begin
      exponent = 10'd1;
      significand = {1'b0, p.exact[22:0]};
      while (!significand[23]) begin
        significand = significand << 1;
        exponent = exponent - 1'b1;
      end
    end
    if (exact_exponent !== exponent || exact_significand !== significand) begin
      return $sformatf("%s gave exponent %0d significand %h, expected %0d and %h", pair_text,
                       $signed(exact_exponent), exact_significand, $signed(exponent), significand);
    end
    return "";
  endfunction

  // ==========================================================================
  // DRIVER AND CHECKER
  // ==========================================================================
  pair_t flights[$];

  task automatic apply(input pair_t p);
    a = p.a;
    b = p.b;
    p.expected = tb_fp32_add(p.a, p.b);
    p.exact = tb_fp32_add_subnormal(p.a, p.b);
    flights.push_back(p);
    @(negedge clk);
    if (flights.size() >= LATENCY) begin
      pair_t done;
      string exact_error;
      done = flights.pop_front();
      check(sum === done.expected, $sformatf("%h + %h gave %h, expected %h", done.a, done.b, sum, done.expected));
      class_count[classify(done.expected)]++;
      exact_error = check_exact(done);
      check(exact_error == "", {"SUBNORMALS ", exact_error});
      if (done.exact[30:23] == '0 && done.exact[22:0] != '0) class_count["subnormal with SUBNORMALS"]++;
    end
  endtask

  task automatic drain_flights();
    pair_t idle;
    idle.a = '0;
    idle.b = '0;
    repeat (LATENCY) apply(idle);
    flights.delete();
  endtask

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    int unsigned seed;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    a = '0;
    b = '0;
    build_edges();
    @(negedge clk);

    // every ordered pair of edge operands
    foreach (edges[i]) begin
      foreach (edges[j]) begin
        pair_t p;
        p.a = edges[i];
        p.b = edges[j];
        apply(p);
      end
    end

    // results that flush or overflow
    begin
      pair_t p;
      p.a = make(0, 2, 23'd0);
      p.b = make(1, 1, 23'h7F_FFFF);
      apply(p);
      p.a = make(1, 1, 23'h40_0000);
      p.b = make(0, 1, 23'h00_0001);
      apply(p);
      p.a = make(0, 254, 23'h7F_FFFF);
      p.b = make(0, 230, 23'd0);
      apply(p);
      p.a = make(0, 254, 23'h7F_FFFF);
      p.b = make(0, 231, 23'd0);
      apply(p);
      p.a = make(1, 254, 23'h7F_FFFF);
      p.b = make(1, 231, 23'd0);
      apply(p);
    end

    repeat (RANDOM_PAIRS) apply(random_pair());
    drain_flights();

    foreach (class_count[name]) $display("%0d sums of class %s", class_count[name], name);
    check(class_count["zero"] > 0 && class_count["infinity"] > 0 && class_count["nan"] > 0
          && class_count["subnormal with SUBNORMALS"] > 0, "an edge class was never seen");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
