`include "cn_stop_on_fail.svh"

// The synthesis form of the wrapper is built here, so a small array takes the
// flop branch that no product instance of the simulation builds reaches.
module tb_ram;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH = 64;  // 1,024 bits, kept in flops
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned ACCESSES = 20000;

  logic              clk;
  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  cn_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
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
  // ACCESSES
  // ==========================================================================
  logic [WIDTH-1:0] model[DEPTH];
  bit               written[DEPTH];
  int               reads;

  // A read returns the stored word in the cycle after it is issued.
  task automatic access(input bit enable, input bit write, input logic [ADDR_W-1:0] where,
                        input logic [WIDTH-1:0] data);
    bit               expect_read;
    logic [WIDTH-1:0] expected;
    ce          = enable;
    we          = write;
    addr        = where;
    wdata       = data;
    expect_read = enable && !write && written[where];
    expected    = model[where];
    @(negedge clk);
    if (enable && write) begin
      model[where]   = data;
      written[where] = 1'b1;
    end
    if (expect_read) begin
      reads++;
      check(rdata === expected, $sformatf("read of row %0d gave %h, expected %h", where, rdata, expected));
    end
  endtask

  // ==========================================================================
  // TEST
  // ==========================================================================
  initial begin
    int unsigned seed;
    passed = 0;
    failed = 0;
    reads  = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ce    = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    @(negedge clk);

    // fill and read back in order
    for (int row = 0; row < DEPTH; row++) access(1'b1, 1'b1, ADDR_W'(row), WIDTH'($urandom));
    for (int row = 0; row < DEPTH; row++) access(1'b1, 1'b0, ADDR_W'(row), WIDTH'($urandom));

    // a write with the chip enable low is no write
    for (int row = 0; row < DEPTH; row++) begin
      access(1'b0, 1'b1, ADDR_W'(row), ~model[row]);
      access(1'b1, 1'b0, ADDR_W'(row), '0);
    end

    // read after write of the same row
    for (int row = 0; row < DEPTH; row++) begin
      access(1'b1, 1'b1, ADDR_W'(row), WIDTH'($urandom));
      access(1'b1, 1'b0, ADDR_W'(row), '0);
    end

    // random mix
    repeat (ACCESSES) begin
      access($urandom_range(0, 7) != 0, $urandom_range(0, 1) == 1, ADDR_W'($urandom_range(0, DEPTH - 1)),
             WIDTH'($urandom));
    end

    check(reads > 3 * DEPTH, "too few reads were checked");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
