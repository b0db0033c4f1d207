// Reorder-buffer invariants, attached with bind.
module cn_dma_rob_checker
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    parameter int unsigned SLOTS = AXI_LOAD_SLOTS
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [            SLOTS-1:0]         slot_valid,
    input logic [            SLOTS-1:0]         complete,
    input logic                                 alloc,
    input logic                                 slot_free,
    input logic [           SLOT_W-1:0]         slot,
    input logic                                 load_beat,
    input logic [         AXI_ID_W-1:0]         r_id,
    input logic                                 r_last,
    input logic [        ROB_BANKS-1:0]         skid_push,
    input logic [        ROB_BANKS-1:0]         skid_full,
    input logic                                 head_read,
    input logic                                 head_free,
    input logic [           SLOT_W-1:0]         head_slot,
    input logic                                 drain_read,
    input logic                                 drain_free,
    input logic [           SLOT_W-1:0]         drain_slot,
    input logic [            SLOTS-1:0][BEAT_W-1:0] received,
    input logic [            SLOTS-1:0][BEAT_W-1:0] slot_len
);

  logic [SLOT_W-1:0] beat_slot;

  assign beat_slot = r_id[SLOT_W-1:0];

  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> slot_free && !slot_valid[slot])
  else $error("slot allocated while in use");
  assert property (@(posedge clk) disable iff (!rst_n) load_beat |-> slot_valid[beat_slot])
  else $error("R beat for a slot not in use");
  assert property (@(posedge clk) disable iff (!rst_n) load_beat |-> r_last == (received[beat_slot] == slot_len[beat_slot]))
  else $error("R burst length differs from the request");
  assert property (@(posedge clk) disable iff (!rst_n) (skid_push & skid_full) == '0)
  else $error("bank skid overflow");
  assert property (@(posedge clk) disable iff (!rst_n) head_read |-> slot_valid[head_slot])
  else $error("head read of a free slot");
  assert property (@(posedge clk) disable iff (!rst_n) drain_read |-> slot_valid[drain_slot] && complete[drain_slot])
  else $error("direct read of a slot that is free or incomplete");
  assert property (@(posedge clk) disable iff (!rst_n) drain_free |-> slot_valid[drain_slot] && complete[drain_slot])
  else $error("slot released before all its beats arrived");
  assert property (@(posedge clk) disable iff (!rst_n) head_free && drain_free |-> head_slot != drain_slot)
  else $error("slot released twice");

endmodule

bind cn_dma_rob cn_dma_rob_checker #(
    .SLOTS(SLOTS)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .slot_valid(slot_valid),
    .complete  (complete),
    .alloc     (alloc),
    .slot_free (slot_free),
    .slot      (slot),
    .load_beat (load_beat),
    .r_id      (r_id),
    .r_last    (r_last),
    .skid_push (skid_push),
    .skid_full (skid_full),
    .head_read (head_read),
    .head_free (head_free),
    .head_slot (head.slot),
    .drain_read(drain_read),
    .drain_free(drain_free),
    .drain_slot(drain_slot),
    .received  (received),
    .slot_len  (slot_len)
);
