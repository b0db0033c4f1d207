// Queue room assertions of the drain's binary32 adders, attached with bind.
module cn_cluster_float_add_checker #(
    parameter int unsigned DEPTH  = 4,
    parameter int unsigned HELD_W = $clog2(DEPTH + 1) + 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              push,
    input logic              full,
    input logic              pop,
    input logic              empty,
    input logic [HELD_W-1:0] held
);

  // ROOM
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("binary32 adder pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) held <= HELD_W'(DEPTH))
  else $error("binary32 adder holds more words than its queue");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("binary32 adder popped an empty queue");

endmodule

bind cn_cluster_float_add cn_cluster_float_add_checker #(
    .DEPTH (DEPTH),
    .HELD_W(HELD_W)
) u_float_add_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (add_valid),
    .full (queue_full[0]),
    .pop  (out_valid && out_ready),
    .empty(queue_empty[0]),
    .held (held)
);
