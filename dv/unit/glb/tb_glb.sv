`include "cn_stop_on_fail.svh"

module tb_glb;

  localparam int unsigned TIMEOUT_CYCLES = 400000;
  localparam int unsigned WORDS = 2000;

  logic clk;
  int   seed;
  int   passed;
  int   failed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // SECDED CODE
  // ==========================================================================
  logic [31:0] enc_data;
  logic [38:0] enc_code;
  logic [38:0] dec_code;
  logic [31:0] dec_data;
  logic        dec_corrected;
  logic        dec_uncorrectable;

  cn_secded_enc u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  cn_secded_dec u_dec (
      .code         (dec_code),
      .data         (dec_data),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

  function automatic void tally(input logic ok, input string what);
    if (ok === 1'b1) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("SECDED: %s", what);
      `CN_STOP_ON_FAIL(passed, failed)
    end
  endfunction

  task automatic secded_check();
    logic [38:0] code;
    for (int w = 0; w < WORDS; w++) begin
      enc_data = (w == 0) ? '0 : (w == 1) ? '1 : $urandom();
      #1;
      code = enc_code;
      tally(code[31:0] == enc_data, "code does not carry the data");

      dec_code = code;
      #1;
      tally(dec_data == enc_data && !dec_corrected && !dec_uncorrectable, $sformatf("clean word %h flagged", enc_data));

      // every single flip
      for (int b = 0; b < 39; b++) begin
        dec_code = code ^ (39'(1) << b);
        #1;
        tally(dec_data == enc_data && dec_corrected && !dec_uncorrectable, $sformatf(
              "word %h bit %0d not corrected", enc_data, b));
      end

      // every double flip on the first words, a sample on the rest
      for (int pair = 0; pair < ((w < 8) ? 741 : 24); pair++) begin
        int first;
        int second;
        if (w < 8) begin
          first  = 0;
          second = pair;
          while (second >= 38 - first) begin
            second -= 38 - first;
            first++;
          end
          second += first + 1;
        end else begin
          first = $urandom_range(38);
          do second = $urandom_range(38); while (second == first);
        end
        dec_code = code ^ (39'(1) << first) ^ (39'(1) << second);
        #1;
        tally(dec_uncorrectable && !dec_corrected, $sformatf(
              "word %h bits %0d and %0d not detected", enc_data, first, second));
      end
    end
  endtask

  // ==========================================================================
  // INSTANCES
  // ==========================================================================
  int   small_passed;
  int   small_failed;
  logic small_finished;
  int   full_passed;
  int   full_failed;
  logic full_finished;

  tb_glb_env #(
      .NODES (2),
      .CYCLES(20000)
  ) u_small (
      .clk     (clk),
      .passed  (small_passed),
      .failed  (small_failed),
      .finished(small_finished)
  );

  tb_glb_env #(
      .NODES (8),
      .CYCLES(12000)
  ) u_full (
      .clk     (clk),
      .passed  (full_passed),
      .failed  (full_failed),
      .finished(full_finished)
  );

  initial begin
    int cycles;
    passed = 0;
    failed = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    secded_check();
    $display("SECDED: %0d passed, %0d failed", passed, failed);

    cycles = 0;
    while (!(small_finished === 1'b1 && full_finished === 1'b1) && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= TIMEOUT_CYCLES) begin
      $display("timeout after %0d cycles", cycles);
      failed++;
    end
    $display("NODES=2: %0d passed, %0d failed", small_passed, small_failed);
    $display("NODES=8: %0d passed, %0d failed", full_passed, full_failed);
    passed += small_passed + full_passed;
    failed += small_failed + full_failed;
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
