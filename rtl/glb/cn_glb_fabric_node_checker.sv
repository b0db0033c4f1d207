// Link and return assertions for cn_glb_fabric_node, attached with bind.
module cn_glb_fabric_node_checker #(
    parameter int unsigned LINK_DEPTH    = 3,
    parameter int unsigned LINK_CREDIT_W = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [1:0][LINK_CREDIT_W-1:0] link_credit,
    input logic [1:0]                    valid,
    input logic [1:0]                    credit,
    input logic [1:0]                    rvalid,
    input logic [1:0]                    tag_pending
);

  // LINK CREDIT BOUND
  // Requests in the slice queue or behind a credit not yet counted. The count
  // is a bit wider than the credit count, so a wrap of the credit count shows
  // as a sum other than the queue depth.
  logic [1:0][LINK_CREDIT_W:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        outstanding[b] <= outstanding[b] + (LINK_CREDIT_W + 1)'(valid[b]) - (LINK_CREDIT_W + 1)'(credit[b]);
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[b] <= (LINK_CREDIT_W + 1)'(LINK_DEPTH))
    else $error("bank %0d requests in flight beyond the slice queue depth", b);
    assert property (@(posedge clk) disable iff (!rst_n)
        (LINK_CREDIT_W + 1)'(link_credit[b]) + outstanding[b] == (LINK_CREDIT_W + 1)'(LINK_DEPTH))
    else $error("bank %0d link credits and requests in flight do not add up to the queue depth", b);
    assert property (@(posedge clk) disable iff (!rst_n) valid[b] |-> link_credit[b] != '0)
    else $error("bank %0d request sent without a link credit", b);
    assert property (@(posedge clk) disable iff (!rst_n) credit[b] |-> outstanding[b] != '0)
    else $error("bank %0d credit returned with no request in the slice", b);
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
    .valid      (slice.valid),
    .credit     (slice.credit),
    .rvalid     (slice.rvalid),
    .tag_pending(tag_pending)
);
