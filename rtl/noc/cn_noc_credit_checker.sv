// Assertions for cn_noc_credit, attached with bind.
module cn_noc_credit_checker
  import cn_pkg::*;
#(
    parameter int unsigned NODES = MAX_NODES
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               restore,
    input logic [NODES-1:0]                   dest,
    input logic                               send,
    input logic [NODES-1:0]                   credit_in,
    input logic [NODES-1:0][NOC_CREDIT_W-1:0] count
);

  for (genvar d = 0; d < NODES; d++) begin : g_dest
    // RANGE
    assert property (@(posedge clk) disable iff (!rst_n) count[d] <= NOC_CREDIT_W'(NOC_BUF_DEPTH))
    else $error("credit counter %0d above the buffer depth", d);

    // NO SEND WITHOUT CREDIT
    assert property (@(posedge clk) disable iff (!rst_n || restore) (send && dest[d]) |-> count[d] != '0)
    else $error("word sent to destination %0d without a credit", d);

    // NO CREDIT BEYOND FULL
    assert property (@(posedge clk) disable iff (!rst_n || restore) (credit_in[d] && dest[d] && !send) |->
        count[d] != NOC_CREDIT_W'(NOC_BUF_DEPTH))
    else $error("credit returned by destination %0d while its counter is full", d);
  end

endmodule

bind cn_noc_credit cn_noc_credit_checker #(
    .NODES(NODES)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .restore  (restore),
    .dest     (dest),
    .send     (send),
    .credit_in(credit_in),
    .count    (count)
);
