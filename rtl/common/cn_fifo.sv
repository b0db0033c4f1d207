// Synchronous first-in first-out queue in flops.
module cn_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned BANKS = 1,  // storage arrays side by side, each WIDTH / BANKS wide
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               flush,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    output logic               full,
    input  logic               pop,
    output logic [  WIDTH-1:0] pop_data,
    output logic               empty,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned BANK_W = WIDTH / (BANKS > 0 ? BANKS : 1);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic             do_push;
  logic             do_pop;

  assign do_push  = push && !full;
  assign do_pop   = pop && !empty;
  assign full     = count == COUNT_W'(DEPTH);
  assign empty    = count == '0;

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (do_push) wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      if (do_pop) rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      count <= count + COUNT_W'(do_push) - COUNT_W'(do_pop);
    end
  end

  // STORAGE
  // A wide queue is kept as several arrays under one set of pointers, so
  // that no inferred memory is wider than a bank.
  if (BANKS == 0 || BANK_W * BANKS != WIDTH) begin : g_bad_banks
    $error("cn_fifo: WIDTH must be a multiple of BANKS");
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [BANK_W-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (do_push) storage[wr_ptr] <= push_data[b*BANK_W+:BANK_W];
    end

    assign pop_data[b*BANK_W+:BANK_W] = storage[rd_ptr];
  end

endmodule
