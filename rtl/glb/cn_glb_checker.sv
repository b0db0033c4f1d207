// Arbitration, handshake and latency assertions for cn_glb, attached with bind.
module cn_glb_checker #(
    parameter int unsigned PORTS   = 8,
    parameter int unsigned SOURCES = 10
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       init_done,
    input logic [      1:0][             SOURCES-1:0] bank_req,
    input logic [      1:0][             SOURCES-1:0] bank_gnt,
    input logic [PORTS-1:0]                           port_req,
    input logic [PORTS-1:0]                           port_gnt,
    input logic [PORTS-1:0]                           port_we,
    input logic [PORTS-1:0]                           port_bank,
    input logic [PORTS-1:0][   cn_pkg::GLB_ROW_W-1:0] port_row,
    input logic [PORTS-1:0][cn_pkg::GLB_ROW_BITS-1:0] port_wdata,
    input logic [PORTS-1:0][   cn_pkg::GLB_LANES-1:0] port_lane_we,
    input logic [PORTS-1:0]                           port_rvalid,
    input logic [      1:0]                           dma_pending,
    input logic [      1:0]                           dma_gnt,
    input logic [      1:0]                           dma_we,
    input logic [      1:0]                           dma_valid,
    input logic [      1:0]                           dma_credit,
    input logic [      1:0]                           dma_credit_write,
    input logic [      1:0]                           dma_rvalid
);

  localparam int unsigned SRC_MAINT = SOURCES - 1;
  localparam int unsigned LATENCY = cn_pkg::GLB_RD_LATENCY;

  // RESET AND INITIALIZATION
  assert property (@(posedge clk) !rst_n |-> bank_gnt == '0)
  else $error("grant while rst_n is low");
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("init_done fell without reset");

  for (genvar b = 0; b < 2; b++) begin : g_bank
    // ARBITRATION
    assert property (@(posedge clk) disable iff (!rst_n) (bank_gnt[b] & ~bank_req[b]) == '0)
    else $error("bank %0d grant without request", b);
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_gnt[b]))
    else $error("bank %0d granted twice in one cycle", b);
    assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> bank_gnt[b] == SOURCES'(1 << SRC_MAINT))
    else $error("bank %0d granted other than the sweep during initialization", b);
    assert property (@(posedge clk) disable iff (!rst_n) init_done && (bank_req[b] != '0) |-> bank_gnt[b] != '0)
    else $error("bank %0d idle with a request pending", b);

    // DMA LINK
    assert property (@(posedge clk) disable iff (!rst_n) dma_gnt[b] |-> dma_pending[b])
    else $error("bank %0d DMA grant with an empty queue", b);
    assert property (@(posedge clk) disable iff (!rst_n) dma_credit[b] == $past(dma_gnt[b]))
    else $error("bank %0d DMA credit not exactly one cycle after a grant", b);
    assert property (@(posedge clk) disable iff (!rst_n) dma_credit_write[b] == $past(dma_gnt[b] && dma_we[b]))
    else $error("bank %0d DMA write credit not exactly one cycle after a write grant", b);
    assert property (@(posedge clk) disable iff (!rst_n) dma_valid[b] && !dma_pending[b] |=> dma_pending[b])
    else $error("bank %0d DMA request lost on the way into the queue", b);
    assert property (@(posedge clk) disable iff (!rst_n) dma_gnt[b] && !dma_we[b] |-> ##LATENCY dma_rvalid[b])
    else $error("bank %0d DMA read data late or lost", b);
    assert property (@(posedge clk) disable iff (!rst_n) dma_rvalid[b] |-> $past(dma_gnt[b] && !dma_we[b], LATENCY))
    else $error("bank %0d DMA read data without a read grant", b);
  end

  for (genvar i = 0; i < PORTS; i++) begin : g_port
    // COMPUTE HANDSHAKE
    assert property (@(posedge clk) disable iff (!rst_n) port_req[i] && !port_gnt[i] |=> port_req[i] && $stable(
        {port_we[i], port_bank[i], port_row[i]}
    ))
    else $error("port %0d request dropped or changed before its grant", i);
    assert property (@(posedge clk) disable iff (!rst_n) port_req[i] && !port_gnt[i] && port_we[i] |=> $stable(
        {port_wdata[i], port_lane_we[i]}
    ))
    else $error("port %0d write data changed before its grant", i);
    assert property (@(posedge clk) disable iff (!rst_n) port_gnt[i] |-> port_req[i])
    else $error("port %0d grant without request", i);
    assert property (@(posedge clk) disable iff (!rst_n) port_gnt[i] && !port_we[i] |-> ##LATENCY port_rvalid[i])
    else $error("port %0d read data late or lost", i);
    assert property (@(posedge clk) disable iff (!rst_n) port_rvalid[i] |-> $past(port_gnt[i] && !port_we[i], LATENCY))
    else $error("port %0d read data without a read grant", i);
  end

endmodule

bind cn_glb cn_glb_checker #(
    .PORTS  (PORTS),
    .SOURCES(SOURCES)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_done       (init_done),
    .bank_req        (bank_req),
    .bank_gnt        (bank_gnt),
    .port_req        (port_req),
    .port_gnt        (port_gnt),
    .port_we         (port_we),
    .port_bank       (port_bank),
    .port_row        (port_row),
    .port_wdata      (port_wdata),
    .port_lane_we    (port_lane_we),
    .port_rvalid     (port_rvalid),
    .dma_pending     (dma_pending),
    .dma_gnt         (dma_gnt),
    .dma_we          (dma_we),
    .dma_valid       (fabric.valid),
    .dma_credit      (fabric.credit),
    .dma_credit_write(fabric.credit_write),
    .dma_rvalid      (fabric.rvalid)
);
