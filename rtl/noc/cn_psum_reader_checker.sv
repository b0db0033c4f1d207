// Assertions for cn_psum_reader, attached with bind.
module cn_psum_reader_checker #(
    parameter int unsigned RETURN_DEPTH = 4,
    parameter int unsigned SLOT_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              fifo_push,
    input logic              fifo_full,
    input logic [SLOT_W-1:0] slots
);

  // RETURN FIFO
  assert property (@(posedge clk) disable iff (!rst_n) slots <= SLOT_W'(RETURN_DEPTH))
  else $error("psum reader reserved more words than the return fifo holds");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
  else $error("psum reader return fifo overflow");

endmodule

bind cn_psum_reader cn_psum_reader_checker #(
    .RETURN_DEPTH(RETURN_DEPTH),
    .SLOT_W      (SLOT_W)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .fifo_push(fifo_push),
    .fifo_full(fifo_full),
    .slots    (slots)
);
