// Credit counter range of every network source, attached with bind.
module cn_noc_credit_props
  import cn_pkg::*;
#(
    parameter int unsigned NODES = MAX_NODES
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NODES-1:0]                   dest,
    input logic [NODES-1:0][NOC_CREDIT_W-1:0] count
);

  for (genvar d = 0; d < NODES; d++) begin : g_dest
`ifdef FORMAL
    assert property (@(posedge clk) !rst_n || !dest[d] || count[d] <= NOC_CREDIT_W'(NOC_BUF_DEPTH));
`else
    assert property (@(posedge clk) disable iff (!rst_n) dest[d] |-> count[d] <= NOC_CREDIT_W'(NOC_BUF_DEPTH))
    else $error("credit counter of destination %0d out of range", d);
`endif
  end

endmodule

bind cn_noc_credit cn_noc_credit_props #(
    .NODES(NODES)
) u_props (
    .clk  (clk),
    .rst_n(rst_n),
    .dest (dest),
    .count(count)
);
