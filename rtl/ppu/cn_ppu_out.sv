// Output queue, row merging and global-buffer writes of the post-processor.
module cn_ppu_out
  import cn_pkg::*;
  import cn_ppu_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    flush,
    input  logic                    [OUT_WORDS-1:0] push,           // 01 or 11, entry 0 first
    input  cn_ppu_entry_t           [OUT_WORDS-1:0] push_entry,
    input  logic                    [          1:0] reserve,        // outputs accepted from the drain this cycle
    output logic                                    space,          // room for two more outputs
    output logic                                    busy,           // a write waits for its grant
    output logic                                    final_granted,
           cn_glb_port_if.requester                 port
);

  localparam int unsigned BANK_DEPTH = QUEUE_DEPTH / 2;
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);

  // ==========================================================================
  // QUEUE
  // ==========================================================================
  // Two interleaved FIFOs take up to two outputs per cycle and present the
  // two oldest at their heads.
  logic          [OUT_WORDS-1:0]                   bank_push;
  cn_ppu_entry_t [OUT_WORDS-1:0]                   bank_push_entry;
  logic          [OUT_WORDS-1:0]                   bank_pop;
  cn_ppu_entry_t [OUT_WORDS-1:0]                   bank_head;
  logic          [OUT_WORDS-1:0]                   bank_empty;
  // full and count are observed by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [OUT_WORDS-1:0]                   bank_full;
  logic          [OUT_WORDS-1:0][BANK_COUNT_W-1:0] bank_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            write_bank;  // bank of the next output pushed
  logic                                            read_bank;  // bank of the oldest output

  always_comb begin
    bank_push = '0;
    bank_push_entry[0] = push_entry[write_bank];
    bank_push_entry[1] = push_entry[!write_bank];
    if (push[0]) bank_push[write_bank] = 1'b1;
    if (push[1]) bank_push[!write_bank] = 1'b1;
  end

  for (genvar b = 0; b < OUT_WORDS; b++) begin : g_bank
    cn_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(BANK_DEPTH)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .push     (bank_push[b]),
        .push_data(bank_push_entry[b]),
        .full     (bank_full[b]),
        .pop      (bank_pop[b]),
        .pop_data (bank_head[b]),
        .empty    (bank_empty[b]),
        .count    (bank_count[b])
    );
  end

  // ==========================================================================
  // MERGE
  // ==========================================================================
  cn_ppu_entry_t oldest;
  cn_ppu_entry_t second;
  logic          oldest_ready;
  logic          second_ready;
  logic          slot_free;
  logic          take_one;
  logic          take_two;
  logic          load;

  always_comb begin
    oldest = bank_head[read_bank];
    second = bank_head[!read_bank];
    oldest_ready = !bank_empty[read_bank];
    second_ready = !bank_empty[!read_bank];
    slot_free = !port.req || port.gnt;
    // an output that pairs with the next one waits for it
    take_one = oldest_ready && !oldest.meta.pairs;
    take_two = oldest_ready && oldest.meta.pairs && second_ready;
    load = slot_free && (take_one || take_two) && !flush;
    bank_pop = '0;
    if (load) begin
      bank_pop[read_bank] = 1'b1;
      if (take_two) bank_pop[!read_bank] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_bank <= 1'b0;
      read_bank  <= 1'b0;
    end else begin
      if (push[0] != push[1]) write_bank <= !write_bank;
      if (load && take_one) read_bank <= !read_bank;
    end
  end

  // ==========================================================================
  // WRITE PORT
  // ==========================================================================
  logic                    request;
  logic [ GLB_LOCAL_W-1:0] write_row;
  logic [GLB_ROW_BITS-1:0] write_data;
  logic [   GLB_LANES-1:0] write_lanes;
  logic                    write_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request <= 1'b0;
      write_final <= 1'b0;
    end else if (load) begin
      request <= 1'b1;
      write_final <= oldest.meta.final_step || (take_two && second.meta.final_step);
    end else begin
      // a flushed tile still completes the write it has presented
      if (port.gnt) request <= 1'b0;
      if (port.gnt || flush) write_final <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      write_row <= oldest.meta.addr[OUT_ADDR_W-1:1];
      if (take_two) begin
        write_lanes <= '1;
        write_data  <= oldest.meta.addr[0] ? {oldest.data, second.data} : {second.data, oldest.data};
      end else begin
        write_lanes <= oldest.meta.addr[0] ? 4'b1100 : 4'b0011;
        write_data  <= {oldest.data, oldest.data};
      end
    end
  end

  assign port.req = request;
  assign port.we = 1'b1;
  assign port.addr = write_row;
  assign port.wdata = write_data;
  assign port.lane_we = write_lanes;

  assign busy = request;
  assign final_granted = request && port.gnt && write_final;

  // ==========================================================================
  // CREDITS
  // ==========================================================================
  // Space is counted from drain acceptance, so outputs in the lane pipelines
  // always find a queue entry and the pipelines never stall.
  logic [CREDIT_W-1:0] credits;
  logic [         1:0] released;

  assign released = load ? (take_two ? 2'd2 : 2'd1) : 2'd0;
  assign space = credits >= CREDIT_W'(2);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) credits <= CREDIT_W'(QUEUE_DEPTH);
    else credits <= credits - CREDIT_W'(reserve) + CREDIT_W'(released);
  end

endmodule
