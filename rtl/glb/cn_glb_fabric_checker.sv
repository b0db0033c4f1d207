// Credit, order-buffer and return assertions for cn_glb_fabric, attached with bind.
module cn_glb_fabric_checker #(
    parameter int unsigned BANKS        = 16,
    parameter int unsigned WR_DEPTH     = 6,
    parameter int unsigned CREDIT_W     = 3,
    parameter int unsigned SLOTS        = 8,
    parameter int unsigned TAG_W        = 3,
    parameter int unsigned SLOT_COUNT_W = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [       BANKS-1:0][CREDIT_W-1:0] credit,
    input logic [       BANKS-1:0]               wr_release,
    input logic [SLOT_COUNT_W-1:0]               slots_used,
    input logic [       TAG_W-1:0]               head_slot,
    input logic [       TAG_W-1:0]               alloc_slot,
    input logic [       SLOTS-1:0][         1:0] slot_done,
    input logic [       BANKS-1:0]               ret_valid,
    input logic [       BANKS-1:0][   TAG_W-1:0] ret_tag,
    input logic [       BANKS-1:0]               ret_row,
    input logic                                  rd_valid,
    input logic                                  rd_ready,
    input logic                                  rsp_valid
);

  // CREDITS
  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    logic [TAG_W-1:0] age;

    assign age = ret_tag[k] - head_slot;

    assert property (@(posedge clk) disable iff (!rst_n) credit[k] <= CREDIT_W'(WR_DEPTH))
    else $error("bank %0d write credits above queue depth", k);
    assert property (@(posedge clk) disable iff (!rst_n) wr_release[k] |-> credit[k] < CREDIT_W'(WR_DEPTH))
    else $error("bank %0d released a write it never took", k);

    // RETURNS
    assert property (@(posedge clk) disable iff (!rst_n) ret_valid[k] |-> SLOT_COUNT_W'(age) < slots_used)
    else $error("bank %0d returned to a free slot", k);
    assert property (@(posedge clk) disable iff (!rst_n) ret_valid[k] |-> !slot_done[ret_tag[k]][ret_row[k]])
    else $error("bank %0d returned a row twice", k);
  end

  // Returns are merged into the order buffer with an AND-OR, so no two may
  // name the same slot row in one cycle.
  for (genvar j = 0; j < BANKS; j++) begin : g_first
    for (genvar k = j + 1; k < BANKS; k++) begin : g_second
      assert property (@(posedge clk) disable iff (!rst_n) !(ret_valid[j] && ret_valid[k] &&
          ret_tag[j] == ret_tag[k] && ret_row[j] == ret_row[k]))
      else $error("banks %0d and %0d returned to one slot row", j, k);
    end
  end

  // ORDER BUFFER
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= SLOT_COUNT_W'(SLOTS))
  else $error("read slots above capacity");
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_ready |-> slots_used < SLOT_COUNT_W'(SLOTS))
  else $error("read accepted with every slot in use");
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> slots_used != '0)
  else $error("response with no read in flight");
  assert property (@(posedge clk) disable iff (!rst_n) TAG_W'(alloc_slot - head_slot) == TAG_W'(slots_used))
  else $error("read slot pointers disagree with the count");

endmodule

bind cn_glb_fabric cn_glb_fabric_checker #(
    .BANKS       (BANKS),
    .WR_DEPTH    (WR_DEPTH),
    .CREDIT_W    (CREDIT_W),
    .SLOTS       (SLOTS),
    .TAG_W       (TAG_W),
    .SLOT_COUNT_W(SLOT_COUNT_W)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .credit    (credit),
    .wr_release(wr_release),
    .slots_used(slots_used),
    .head_slot (head_slot),
    .alloc_slot(alloc_slot),
    .slot_done (slot_done),
    .ret_valid (ret_valid),
    .ret_tag   (ret_tag),
    .ret_row   (ret_row),
    .rd_valid  (dma.rd_valid),
    .rd_ready  (dma.rd_ready),
    .rsp_valid (dma.rsp_valid)
);
