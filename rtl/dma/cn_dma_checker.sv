// AXI, GLB-port and job-interface assertions of the DMA, attached with bind.
module cn_dma_checker
  import cn_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    ar_valid,
    input logic                                    ar_ready,
    input logic [  AXI_ID_W-1:0]                   ar_id,
    input logic [AXI_ADDR_W-1:0]                   ar_addr,
    input logic [           7:0]                   ar_len,
    input logic [           2:0]                   ar_size,
    input logic [           1:0]                   ar_burst,
    input logic                                    r_valid,
    input logic                                    r_ready,
    input logic [  AXI_ID_W-1:0]                   r_id,
    input logic                                    r_last,
    input logic                                    aw_valid,
    input logic                                    aw_ready,
    input logic [  AXI_ID_W-1:0]                   aw_id,
    input logic [AXI_ADDR_W-1:0]                   aw_addr,
    input logic [           7:0]                   aw_len,
    input logic [           2:0]                   aw_size,
    input logic [           1:0]                   aw_burst,
    input logic                                    w_valid,
    input logic                                    w_ready,
    input logic [AXI_DATA_W-1:0]                   w_data,
    input logic [AXI_STRB_W-1:0]                   w_strb,
    input logic                                    w_last,
    input logic                                    b_valid,
    input logic                                    b_ready,
    input logic [           1:0]                   wr_valid,
    input logic [           1:0]                   wr_ready,
    input logic [           1:0][  GLB_GROW_W-1:0] wr_addr,
    input logic [           1:0][GLB_ROW_BITS-1:0] wr_data,
    input logic                                    rd_valid,
    input logic                                    rd_ready,
    input logic [           1:0]                   rd_row_valid,
    input logic [           1:0][  GLB_GROW_W-1:0] rd_addr,
    input logic                                    fetch_req_valid,
    input logic                                    fetch_req_ready,
    input logic                                    fetch_req_id
);

  // HANDSHAKE STABILITY
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid && !ar_ready |=> ar_valid && $stable(
      {ar_id, ar_addr, ar_len, ar_size, ar_burst}
  ))
  else $error("AR changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid && !aw_ready |=> aw_valid && $stable(
      {aw_id, aw_addr, aw_len, aw_size, aw_burst}
  ))
  else $error("AW changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      {w_data, w_strb, w_last}
  ))
  else $error("W changed before its handshake");
  for (genvar p = 0; p < 2; p++) begin : g_wr
    assert property (@(posedge clk) disable iff (!rst_n) wr_valid[p] && !wr_ready[p] |=> wr_valid[p] && $stable(
        {wr_addr[p], wr_data[p]}
    ))
    else $error("GLB write changed before its handshake");
  end
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && !rd_ready |=> rd_valid && $stable(
      {rd_addr, rd_row_valid}
  ))
  else $error("GLB read changed before its handshake");
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> rd_row_valid[0])
  else $error("GLB read without its first row");

  // BURST RULES
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> ar_burst == 2'b01 && ar_size == 3'd5 &&
      ar_addr[4:0] == '0 && ar_len < 8'(AXI_MAX_BEATS) && 8'(ar_addr[11:5]) + ar_len < 8'd128)
  else $error("AR burst breaks the burst rules");
  assert property (@(posedge clk) disable iff (!rst_n) aw_valid |-> aw_burst == 2'b01 && aw_size == 3'd5 &&
      aw_addr[4:0] == '0 && aw_len < 8'(AXI_MAX_BEATS) && 8'(aw_addr[11:5]) + aw_len < 8'd128 &&
      aw_id == AXI_WRITE_ID)
  else $error("AW burst breaks the burst rules");

  // RESET VALUES
  assert property (@(posedge clk) !rst_n |=> !ar_valid && !aw_valid && !w_valid)
  else $error("AXI valid high out of reset");

  // READS IN FLIGHT
  logic [6:0] reads;
  logic [63:0] id_busy;
  logic ar_take;
  logic r_done;

  assign ar_take = ar_valid && ar_ready;
  assign r_done  = r_valid && r_ready && r_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads   <= '0;
      id_busy <= '0;
    end else begin
      reads <= reads + 7'(ar_take) - 7'(r_done);
      if (ar_take) id_busy[ar_id] <= 1'b1;
      if (r_done) id_busy[r_id] <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) reads <= 7'd64)
  else $error("more than 64 reads in flight");
  assert property (@(posedge clk) disable iff (!rst_n) ar_take && ar_id < AXI_ID_W'(AXI_LOAD_SLOTS) |-> !id_busy[ar_id])
  else $error("tile-load ARID reused while its read is in flight");
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && r_ready |-> id_busy[r_id])
  else $error("R beat for an ID with no read in flight");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_req_valid && fetch_req_ready |=> ar_valid &&
      ar_id == ($past(fetch_req_id) ? AXI_FETCH_ID1 : AXI_FETCH_ID0))
  else $error("command fetch did not take the AR channel");

  // ARIDs 62 and 63 carry command fetches and nothing else
  logic fetch_pending;
  always_ff @(posedge clk) begin
    if (!rst_n) fetch_pending <= 1'b0;
    else if (fetch_req_valid && fetch_req_ready) fetch_pending <= 1'b1;
    else if (ar_take) fetch_pending <= 1'b0;
  end
  assert property (@(posedge clk) disable iff (!rst_n) ar_valid |-> (ar_id >= AXI_ID_W'(AXI_LOAD_SLOTS)) == fetch_pending)
  else $error("ARID range does not match the request kind");

  // B RESPONSES
  logic [7:0] writes;
  always_ff @(posedge clk) begin
    if (!rst_n) writes <= '0;
    else writes <= writes + 8'(aw_valid && aw_ready) - 8'(b_valid && b_ready);
  end
  assert property (@(posedge clk) disable iff (!rst_n) writes <= 8'(AXI_MAX_WRITES))
  else $error("more than 64 write bursts await B");

endmodule

bind cn_dma cn_dma_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ar_valid       (axi.ar_valid),
    .ar_ready       (axi.ar_ready),
    .ar_id          (axi.ar_id),
    .ar_addr        (axi.ar_addr),
    .ar_len         (axi.ar_len),
    .ar_size        (axi.ar_size),
    .ar_burst       (axi.ar_burst),
    .r_valid        (axi.r_valid),
    .r_ready        (axi.r_ready),
    .r_id           (axi.r_id),
    .r_last         (axi.r_last),
    .aw_valid       (axi.aw_valid),
    .aw_ready       (axi.aw_ready),
    .aw_id          (axi.aw_id),
    .aw_addr        (axi.aw_addr),
    .aw_len         (axi.aw_len),
    .aw_size        (axi.aw_size),
    .aw_burst       (axi.aw_burst),
    .w_valid        (axi.w_valid),
    .w_ready        (axi.w_ready),
    .w_data         (axi.w_data),
    .w_strb         (axi.w_strb),
    .w_last         (axi.w_last),
    .b_valid        (axi.b_valid),
    .b_ready        (axi.b_ready),
    .wr_valid       (glb.wr_valid),
    .wr_ready       (glb.wr_ready),
    .wr_addr        (glb.wr_addr),
    .wr_data        (glb.wr_data),
    .rd_valid       (glb.rd_valid),
    .rd_ready       (glb.rd_ready),
    .rd_row_valid   (glb.rd_row_valid),
    .rd_addr        (glb.rd_addr),
    .fetch_req_valid(fetch.req_valid),
    .fetch_req_ready(fetch.req_ready),
    .fetch_req_id   (fetch.req_id)
);
