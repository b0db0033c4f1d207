// Network unit testbench: a 2 x 4 and a 2 x 2 mesh run side by side.
module tb_noc;

  logic clk;
  logic rst_n;
  int   seed;
  int   passed_large;
  int   failed_large;
  logic finished_large;
  int   passed_small;
  int   failed_small;
  logic finished_small;

  initial clk = 1'b0;
  always #1 clk = !clk;

  tb_noc_mesh #(
      .ROWS  (2),
      .COLS  (4),
      .ENV_ID(0)
  ) u_mesh_2x4 (
      .clk     (clk),
      .rst_n   (rst_n),
      .seed    (seed),
      .passed  (passed_large),
      .failed  (failed_large),
      .finished(finished_large)
  );

  tb_noc_mesh #(
      .ROWS  (2),
      .COLS  (2),
      .ENV_ID(1)
  ) u_mesh_2x2 (
      .clk     (clk),
      .rst_n   (rst_n),
      .seed    (seed),
      .passed  (passed_small),
      .failed  (failed_small),
      .finished(finished_small)
  );

  initial begin
    seed  = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (seed == 0) seed = 1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (finished_large && finished_small);
    repeat (4) @(posedge clk);
    $display("%0d passed, %0d failed", passed_large + passed_small, failed_large + failed_small);
    $finish;
  end

  initial begin
    #4000000;
    $display("testbench timeout");
    $display("%0d passed, %0d failed", passed_large + passed_small, failed_large + failed_small + 1);
    $finish;
  end

endmodule
