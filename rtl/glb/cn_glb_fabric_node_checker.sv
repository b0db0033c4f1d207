// Selection and return assertions for cn_glb_fabric_node, attached with bind.
module cn_glb_fabric_node_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] req,
    input logic [1:0] gnt,
    input logic [1:0] we,
    input logic [1:0] rvalid,
    input logic [1:0] ret_valid
);

  localparam int unsigned LATENCY = cn_pkg::GLB_RD_LATENCY;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) gnt[b] |-> req[b])
    else $error("bank %0d grant without a DMA request", b);
    assert property (@(posedge clk) disable iff (!rst_n) rvalid[b] |-> $past(gnt[b] && !we[b], LATENCY))
    else $error("bank %0d read data without a queued read", b);
    assert property (@(posedge clk) disable iff (!rst_n) rvalid[b] |=> ret_valid[b])
    else $error("bank %0d read data not forwarded", b);
  end

endmodule

bind cn_glb_fabric_node cn_glb_fabric_node_checker u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (slice.req),
    .gnt      (slice.gnt),
    .we       (slice.we),
    .rvalid   (slice.rvalid),
    .ret_valid(ret_valid)
);
