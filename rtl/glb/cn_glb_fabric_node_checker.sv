// Link and return assertions for cn_glb_fabric_node, attached with bind.
module cn_glb_fabric_node_checker #(
    parameter int unsigned LINK_DEPTH    = 3,
    parameter int unsigned LINK_CREDIT_W = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [1:0][LINK_CREDIT_W-1:0] link_credit,
    input logic [1:0]                    credit,
    input logic [1:0]                    rvalid,
    input logic [1:0]                    tag_pending
);

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) credit[b] |-> link_credit[b] < LINK_CREDIT_W'(LINK_DEPTH))
    else $error("bank %0d credit returned for a request never sent", b);
    assert property (@(posedge clk) disable iff (!rst_n) rvalid[b] |-> tag_pending[b])
    else $error("bank %0d read data without a read on the link", b);
  end

endmodule

bind cn_glb_fabric_node cn_glb_fabric_node_checker #(
    .LINK_DEPTH   (LINK_DEPTH),
    .LINK_CREDIT_W(LINK_CREDIT_W)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .link_credit(link_credit),
    .credit     (slice.credit),
    .rvalid     (slice.rvalid),
    .tag_pending(tag_pending)
);
