// Queue, credit and merge assertions for cn_ppu_out, attached with bind.
module cn_ppu_out_checker
  import cn_ppu_pkg::*;
#(
    parameter int unsigned BANK_DEPTH   = QUEUE_DEPTH / 2,
    parameter int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            flush,
    input logic         [ OUT_WORDS-1:0]                   push,
    input logic         [ OUT_WORDS-1:0]                   bank_push,
    input logic         [ OUT_WORDS-1:0]                   bank_pop,
    input logic         [ OUT_WORDS-1:0]                   bank_full,
    input logic         [ OUT_WORDS-1:0]                   bank_empty,
    input logic         [ OUT_WORDS-1:0][BANK_COUNT_W-1:0] bank_count,
    input logic         [  CREDIT_W-1:0]                   credits,
    input logic                                            load,
    input logic                                            take_two,
    input cn_ppu_meta_t                                    oldest,
    input logic         [OUT_ADDR_W-1:0]                   second_addr
);

  // ==========================================================================
  // QUEUE BANKS
  // ==========================================================================
  for (genvar b = 0; b < OUT_WORDS; b++) begin : g_bank
    cn_fifo_checker #(
        .DEPTH  (BANK_DEPTH),
        .COUNT_W(BANK_COUNT_W)
    ) u_fifo_checker (
        .clk  (clk),
        .rst_n(rst_n),
        .flush(flush),
        .push (bank_push[b]),
        .full (bank_full[b]),
        .pop  (bank_pop[b]),
        .empty(bank_empty[b]),
        .count(bank_count[b])
    );
  end

  // ==========================================================================
  // ORDER AND CREDITS
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) push != 2'b10)
  else $error("second output pushed without the first");
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(QUEUE_DEPTH))
  else $error("output credits above the queue depth");
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(credits) + 32'(bank_count[0]) + 32'(bank_count[1]) <= QUEUE_DEPTH)
  else $error("queue holds outputs it has no credit for");
  assert property (@(posedge clk) disable iff (!rst_n) bank_count[0] == bank_count[1] ||
      bank_count[0] == bank_count[1] + 1'b1 || bank_count[1] == bank_count[0] + 1'b1)
  else $error("queue banks out of balance");

  // ==========================================================================
  // MERGE
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) load && take_two |->
      oldest.addr[OUT_ADDR_W-1:1] == second_addr[OUT_ADDR_W-1:1] && oldest.addr[0] != second_addr[0])
  else $error("merged outputs are not the two halves of one row");
  assert property (@(posedge clk) disable iff (!rst_n) load && take_two |-> oldest.pairs && !oldest.final_step)
  else $error("final output merged with a later one");

endmodule

bind cn_ppu_out cn_ppu_out_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (flush),
    .push       (push),
    .bank_push  (bank_push),
    .bank_pop   (bank_pop),
    .bank_full  (bank_full),
    .bank_empty (bank_empty),
    .bank_count (bank_count),
    .credits    (credits),
    .load       (load),
    .take_two   (take_two),
    .oldest     (oldest.meta),
    .second_addr(second.meta.addr)
);
