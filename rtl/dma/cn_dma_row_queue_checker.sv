// Occupancy assertions of the dual-push row queue, attached with bind.
module cn_dma_row_queue_checker #(
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic [        1:0] push,
    input logic [COUNT_W-1:0] count,
    input logic               pop,
    input logic               valid
);

  assert property (@(posedge clk) disable iff (!rst_n) push[1] |-> push[0])
  else $error("second row pushed without the first");
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) + 32'(push[0]) + 32'(push[1]) <= DEPTH)
  else $error("row queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("row queue count above depth");
  assert property (@(posedge clk) disable iff (!rst_n) valid == (count != '0))
  else $error("row queue valid out of step with its count");
  logic [COUNT_W-1:0] expected;
  always_ff @(posedge clk) begin
    expected <= count + COUNT_W'(push[0]) + COUNT_W'(push[1]) - COUNT_W'(pop && valid);
  end
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> count == expected)
  else $error("row queue count out of step");

endmodule

bind cn_dma_row_queue cn_dma_row_queue_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .count(count),
    .pop  (pop),
    .valid(valid)
);
