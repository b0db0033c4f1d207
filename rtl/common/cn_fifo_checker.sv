// Handshake and occupancy assertions for cn_fifo, attached with bind.
module cn_fifo_checker #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               push,
    input logic               full,
    input logic               pop,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  // OVERFLOW AND UNDERFLOW
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("push into a full fifo");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("pop from an empty fifo");

  // OCCUPANCY
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("fifo count above depth");
  assert property (@(posedge clk) disable iff (!rst_n || flush) (push && !full && !(pop && !empty)) |=> count == $past(count) + 1'b1)
  else $error("fifo count did not follow a push");

endmodule
