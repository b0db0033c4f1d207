// Reorder-buffer invariants, attached with bind.
module cn_dma_rob_checker
  import cn_pkg::*;
  import cn_dma_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [          SLOT_W:0]             used,
    input logic                                  alloc,
    input logic                                  slot_free,
    input logic                                  load_beat,
    input logic [      AXI_ID_W-1:0]             r_id,
    input logic                                  r_last,
    input logic [     ROB_BANKS-1:0]             skid_push,
    input logic [     ROB_BANKS-1:0]             skid_full,
    input logic                                  read_issue,
    input logic                                  free_head,
    input logic [AXI_LOAD_SLOTS-1:0][BEAT_W-1:0] received,
    input logic [AXI_LOAD_SLOTS-1:0][BEAT_W-1:0] slot_len,
    input logic [        SLOT_W-1:0]             alloc_ptr,
    input logic [        SLOT_W-1:0]             head_ptr
);

  logic [AXI_LOAD_SLOTS-1:0] in_use;
  logic [SLOT_W-1:0] beat_slot;

  assign beat_slot = r_id[SLOT_W-1:0];

  // a slot is in use from its allocation until its head release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use <= '0;
    end else begin
      if (alloc) in_use[alloc_ptr] <= 1'b1;
      if (free_head) in_use[head_ptr] <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) used <= (SLOT_W + 1)'(AXI_LOAD_SLOTS))
  else $error("reorder buffer holds more than 62 slots");
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> slot_free && !in_use[alloc_ptr])
  else $error("slot allocated while in use");
  assert property (@(posedge clk) disable iff (!rst_n) load_beat |-> in_use[beat_slot])
  else $error("R beat for a slot not in use");
  assert property (@(posedge clk) disable iff (!rst_n) load_beat |-> r_last == (received[beat_slot] == slot_len[beat_slot]))
  else $error("R burst length differs from the request");
  assert property (@(posedge clk) disable iff (!rst_n) (skid_push & skid_full) == '0)
  else $error("bank skid overflow");
  assert property (@(posedge clk) disable iff (!rst_n) free_head |-> in_use[head_ptr])
  else $error("head slot released twice");
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> in_use[head_ptr])
  else $error("read of a free slot");

endmodule

bind cn_dma_rob cn_dma_rob_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .used      (used),
    .alloc     (alloc),
    .slot_free (slot_free),
    .load_beat (load_beat),
    .r_id      (r_id),
    .r_last    (r_last),
    .skid_push (skid_push),
    .skid_full (skid_full),
    .read_issue(read_issue),
    .free_head (free_head),
    .received  (received),
    .slot_len  (slot_len),
    .alloc_ptr (alloc_ptr),
    .head_ptr  (head_ptr)
);
