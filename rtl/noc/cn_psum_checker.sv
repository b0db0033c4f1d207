// Assertions for the psum reader, writer and drain queue, attached with bind.
module cn_psum_checker
  import cn_pkg::*;
#(
    parameter int unsigned NODE = 0
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    flush,
    // reader
    input logic                    rd_req,
    input logic [ GLB_LOCAL_W-1:0] rd_addr,
    input logic                    rd_gnt,
    input logic                    rd_rvalid,
    input logic                    rd_start,
    input logic                    rd_busy,
    input logic                    rd_out_valid,
    input logic [ PSUM_WORD_W-1:0] rd_out_data,
    input logic                    rd_out_ready,
    // writer
    input logic                    wr_req,
    input logic [ GLB_LOCAL_W-1:0] wr_addr,
    input logic [GLB_ROW_BITS-1:0] wr_wdata,
    input logic                    wr_gnt,
    // drain
    input logic                    drain_valid,
    input logic                    drain_ready,
    input logic [             1:0] drain_word_valid,
    input logic                    queue_valid,
    input logic                    queue_pop,
    // psum network source
    input logic                    psum_source,
    input logic                    credit_ready
);

  // GLB REQUEST HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n) (rd_req && !rd_gnt) |=> rd_req && $stable(rd_addr))
  else $error("psum reader dropped or changed a request before its grant");

  assert property (@(posedge clk) disable iff (!rst_n) (wr_req && !wr_gnt) |=> wr_req && $stable(
      wr_addr
  ) && $stable(
      wr_wdata
  ))
  else $error("psum writer dropped or changed a request before its grant");

  assert property (@(posedge clk) disable iff (!rst_n) rd_start |-> !rd_busy)
  else $error("psum reader restarted with reads outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) rd_rvalid |-> $past(rd_gnt && rd_req, GLB_RD_LATENCY))
  else $error("psum read data without a granted read");

  // PSUM WORD OUTPUT
  assert property (@(posedge clk) disable iff (!rst_n || flush) (rd_out_valid && !rd_out_ready) |=> rd_out_valid &&
      $stable(
      rd_out_data
  ))
  else $error("psum reader word withdrawn before it was taken");

  // DRAIN INPUT
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> (drain_word_valid == 2'b01 || drain_word_valid == 2'b11))
  else $error("drain word valid neither 01 nor 11");

  assert property (@(posedge clk) disable iff (!rst_n || flush) (drain_valid && !drain_ready) |=> drain_valid)
  else $error("drain withdrew a word before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_valid)
  else $error("drain queue popped while empty");

  // PSUM CREDIT STALLS
  // The testbench reads credit_ran_out of every node, so that a back-pressure
  // case fails when a port it expects to fill never did.
  logic        no_credit;
  int unsigned no_credit_cycles;
  bit          credit_ran_out;

  assign no_credit = psum_source && !credit_ready && !flush;

  cover property (@(posedge clk) disable iff (!rst_n) no_credit && queue_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      no_credit_cycles <= 0;
      credit_ran_out   <= 1'b0;
    end else if (no_credit) begin
      no_credit_cycles <= no_credit_cycles + 1;
      credit_ran_out   <= 1'b1;
    end
  end

  final begin
    if (no_credit_cycles != 0)
      $display("psum source node %0d: %0d cycles without a credit", NODE, no_credit_cycles);
  end

endmodule

bind cn_pnoc cn_psum_checker #(
    .NODE(NODE)
) u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .flush           (flush),
    .rd_req          (glb_rd.req),
    .rd_addr         (glb_rd.addr),
    .rd_gnt          (glb_rd.gnt),
    .rd_rvalid       (glb_rd.rvalid),
    .rd_start        (reader_start),
    .rd_busy         (reader_busy),
    .rd_out_valid    (glb_psum.valid),
    .rd_out_data     (glb_psum.data),
    .rd_out_ready    (glb_psum.ready),
    .wr_req          (glb_wr.req),
    .wr_addr         (glb_wr.addr),
    .wr_wdata        (glb_wr.wdata),
    .wr_gnt          (glb_wr.gnt),
    .drain_valid     (drain.valid),
    .drain_ready     (drain.ready),
    .drain_word_valid(drain.word_valid),
    .queue_valid     (queue_valid),
    .queue_pop       (queue_pop),
    .psum_source     (psum_source),
    .credit_ready    (credit_ready)
);
