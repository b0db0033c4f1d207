// Occupancy assertions for cn_glb_queue, attached with bind.
module cn_glb_queue_checker #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] push,
    input logic               pop,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  logic [COUNT_W:0] room;

  assign room = (COUNT_W + 1)'(DEPTH) - (COUNT_W + 1)'(count);

  // OVERFLOW AND UNDERFLOW
  assert property (@(posedge clk) disable iff (!rst_n) (COUNT_W + 1)'(push[0]) + (COUNT_W + 1)'(push[1]) <= room)
  else $error("push beyond queue depth");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("pop from an empty queue");

  // OCCUPANCY
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("queue count above depth");
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("queue empty flag disagrees with count");

endmodule

bind cn_glb_queue cn_glb_queue_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .count(count)
);
