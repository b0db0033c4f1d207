// Assertions for cn_noc_source, attached with bind.
module cn_noc_source_checker
  import cn_pkg::*;
#(
    parameter int unsigned RETURN_DEPTH = 4,
    parameter int unsigned SLOT_W = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      start,
    input logic                      glb_req,
    input logic [   GLB_LOCAL_W-1:0] glb_addr,
    input logic                      glb_gnt,
    input logic                      glb_rvalid,
    input logic [GLB_RD_LATENCY-1:0] pipe_valid,
    input logic                      fifo_push,
    input logic                      fifo_full,
    input logic                      fifo_pop,
    input logic                      fifo_empty,
    input logic [        SLOT_W-1:0] slots,
    input logic                      word_valid,
    input logic                      credit_ready,
    input logic                      running,
    input logic                      busy
);

  // GLB REQUEST HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) (glb_req && !glb_gnt) |=> glb_req && $stable(glb_addr))
  else $error("source dropped or changed a request before its grant");

  assert property (@(posedge clk) disable iff (!rst_n) glb_rvalid |-> pipe_valid[GLB_RD_LATENCY-1])
  else $error("read data returned without a granted read");

  assert property (@(posedge clk) disable iff (!rst_n) pipe_valid[GLB_RD_LATENCY-1] |-> glb_rvalid)
  else $error("granted read returned no data");

  // RETURN FIFO
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
  else $error("source return fifo overflow");

  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty)
  else $error("source return fifo underflow");

  assert property (@(posedge clk) disable iff (!rst_n) slots <= SLOT_W'(RETURN_DEPTH))
  else $error("source reserved more words than the return fifo holds");

  // CREDITS
  assert property (@(posedge clk) disable iff (!rst_n) word_valid |-> credit_ready && !flush)
  else $error("source sent a word without credits");

  // TILE
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running && !busy && !flush)
  else $error("source started while a walk was in progress");

endmodule

bind cn_noc_source cn_noc_source_checker #(
    .RETURN_DEPTH(RETURN_DEPTH),
    .SLOT_W      (SLOT_W)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .start       (start),
    .glb_req     (glb_req),
    .glb_addr    (glb_addr),
    .glb_gnt     (glb_gnt),
    .glb_rvalid  (glb_rvalid),
    .pipe_valid  (pipe_valid),
    .fifo_push   (fifo_push),
    .fifo_full   (fifo_full),
    .fifo_pop    (fifo_pop),
    .fifo_empty  (fifo_empty),
    .slots       (slots),
    .word_valid  (word_valid),
    .credit_ready(credit_ready),
    .running     (running),
    .busy        (busy)
);
