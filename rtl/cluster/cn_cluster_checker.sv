// Buffer, credit, psum hazard, drain queue and drain handshake assertions of a cluster, attached with bind.
module cn_cluster_checker
  import cn_pkg::*;
#(
    parameter int unsigned PES           = PES_PER_CLUSTER,
    parameter int unsigned PSUM_ADDR_W   = 4,
    parameter int unsigned BUFFERS       = 5,
    parameter int unsigned COUNT_W       = $clog2(NOC_BUF_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // TILE CONTROL
    input logic start,
    input logic abort,
    input logic done,
    input logic accepting, // idle or flushed

    // INPUT BUFFERS
    input logic [BUFFERS-1:0]              buffer_push,
    input logic [BUFFERS-1:0]              buffer_full,
    input logic [BUFFERS-1:0]              credit,
    input logic [BUFFERS-1:0][COUNT_W-1:0] buffer_count,

    // PSUM PIPELINE
    input logic                   mul_valid,
    input logic                   mul_init,
    input logic [PSUM_ADDR_W-1:0] mul_entry,
    input logic                   acc_valid,
    input logic [PSUM_ADDR_W-1:0] acc_entry,
    input logic                   write_valid,
    input logic [PSUM_ADDR_W-1:0] write_entry,

    // DRAIN QUEUES
    input logic queue_push,
    input logic queue_full,

    // DRAIN MODE
    input logic               drain_idle,
    input logic               drain_mode,
    input logic [PES+2:0]     drain_mode_copies,

    // DRAIN OUTPUTS
    input logic                        ppu_valid,
    input logic                        ppu_ready,
    input logic [1:0]                  ppu_word_valid,
    input logic [1:0][PSUM_WORD_W-1:0] ppu_data,
    input logic                        pnoc_valid,
    input logic                        pnoc_ready,
    input logic [1:0]                  pnoc_word_valid,
    input logic [1:0][PSUM_WORD_W-1:0] pnoc_data
);

  // INPUT BUFFERS AND CREDITS
  // A word held in a buffer or popped last cycle is one credit the network
  // does not have, so count plus credit moves only with pushes.
  for (genvar q = 0; q < BUFFERS; q++) begin : g_buffer
    assert property (@(posedge clk) disable iff (!rst_n) buffer_push[q] |-> !buffer_full[q])
    else $error("cluster input buffer %0d overflow", q);

    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> 32'(buffer_count[q]) + 32'(credit[q]) == $past(
        32'(buffer_count[q]) + 32'(buffer_push[q])
    ))
    else $error("cluster input buffer %0d returned a credit without a pop", q);
  end

  // PSUM HAZARD
  // An accumulating step reads its entry in the multiply stage; no older step
  // may still hold that entry in the accumulate or write-back stage.
  assert property (@(posedge clk) disable iff (!rst_n) (mul_valid && !mul_init && acc_valid) |-> acc_entry != mul_entry)
  else $error("psum entry read while its accumulate is in flight");

  assert property (@(posedge clk) disable iff (!rst_n) (mul_valid && !mul_init && write_valid)
      |-> write_entry != mul_entry)
  else $error("psum entry read while its write-back is in flight");

  // DRAIN QUEUES
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("drain queue overflow");

  // DRAIN MODE
  // The drain works from registered copies of the mode bit, one cycle
  // behind it, so the bit may change only while the drain is idle and
  // nothing is pushed.
  assert property (@(posedge clk) disable iff (!rst_n) (queue_push || !drain_idle)
      |-> drain_mode_copies == {(PES + 3) {drain_mode}})
  else $error("drain mode copies differ from the mode while the drain works");

  // DRAIN HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n || abort) (ppu_valid && !ppu_ready) |=> ppu_valid && $stable(
      ppu_word_valid
  ) && $stable(
      ppu_data
  ))
  else $error("drain to the post-processor changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n || abort) (pnoc_valid && !pnoc_ready) |=> pnoc_valid && $stable(
      pnoc_word_valid
  ) && $stable(
      pnoc_data
  ))
  else $error("drain to the psum network changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) ppu_valid |-> ppu_word_valid[0] && !pnoc_valid)
  else $error("drain to the post-processor without a first word");

  assert property (@(posedge clk) disable iff (!rst_n) pnoc_valid |-> pnoc_word_valid[0])
  else $error("drain to the psum network without a first word");

  // TILE CONTROL
  assert property (@(posedge clk) disable iff (!rst_n) start |-> accepting)
  else $error("tile start while a tile runs or flushes");

  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("tile done longer than one cycle");

endmodule

bind cn_cluster cn_cluster_checker #(
    .PES        (PES),
    .PSUM_ADDR_W(PSUM_ADDR_W)
) u_cluster_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (tile.start),
    .abort          (tile.abort),
    .done           (tile.done),
    .accepting      (state == TILE_IDLE),
    .buffer_push    ({psum_net.valid, port_valid}),
    .buffer_full    ({u_drain.net_full, u_fill.buffer_full}),
    .credit         ({psum_net.credit, port_credit}),
    .buffer_count   ({u_drain.net_count, u_fill.buffer_count}),
    .mul_valid      (u_seq.mul_q.valid),
    .mul_init       (u_seq.mul_q.init),
    .mul_entry      (u_seq.mul_q.entry),
    .acc_valid      (u_seq.acc_q.valid),
    .acc_entry      (u_seq.acc_q.entry),
    .write_valid    (u_seq.write_q.valid),
    .write_entry    (u_seq.write_q.entry),
    .queue_push     (write_drain),
    .queue_full     (u_drain.queue_full),
    .drain_idle       (drain_idle),
    .drain_mode       (flags.mac_mode[1]),
    .drain_mode_copies({u_drain.float_ctrl, u_drain.float_out, u_drain.float_sel}),
    .ppu_valid      (drain_ppu.valid),
    .ppu_ready      (drain_ppu.ready),
    .ppu_word_valid (drain_ppu.word_valid),
    .ppu_data       (drain_ppu.data),
    .pnoc_valid     (drain_pnoc.valid),
    .pnoc_ready     (drain_pnoc.ready),
    .pnoc_word_valid(drain_pnoc.word_valid),
    .pnoc_data      (drain_pnoc.data)
);
