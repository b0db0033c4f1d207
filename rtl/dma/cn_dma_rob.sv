// Read reorder buffer: slots of up to eight beats in eight one-port banks, freed as soon as their data has left.
module cn_dma_rob
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    parameter int unsigned SLOTS = AXI_LOAD_SLOTS,
    parameter int unsigned ORDER_DEPTH = ROB_ORDER_ENTRIES,
    localparam int unsigned SKID_DEPTH = 3,
    localparam int unsigned OUT_DEPTH = 4,
    localparam int unsigned DIRECT_DEPTH = 4,
    localparam int unsigned BANK_ROWS = 64
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // allocation
    output logic                  slot_free,
    output logic [    SLOT_W-1:0] slot,
    input  logic                  alloc,
    input  logic [    BEAT_W-1:0] alloc_len,
    input  logic [     JOB_W-1:0] alloc_job,
    input  logic [ RING_ID_W-1:0] alloc_ctx,
    input  logic [   BLOCK_W-1:0] alloc_block,
    input  logic                  alloc_direct,
    input  logic [GLB_GROW_W-1:0] alloc_row,
    input  logic [GLB_GROW_W-1:0] alloc_step,
    input  logic [      JOBS-1:0] poison,
    input  logic [      JOBS-1:0] hold,
    input  logic [     JOB_W-1:0] oldest_job,
    // R channel
    input  logic                  r_valid,
    output logic                  r_ready,
    input  logic [  AXI_ID_W-1:0] r_id,
    input  logic [AXI_DATA_W-1:0] r_data,
    input  logic [           1:0] r_resp,
    input  logic                  r_last,
    // command fetch responses
    output logic                  fetch_valid,
    output logic [AXI_DATA_W-1:0] fetch_data,
    output logic                  fetch_beat_last,
    output logic                  fetch_id,
    output logic                  fetch_error,
    output logic [           1:0] fetch_last,
    // read errors
    output logic                  read_error,
    output logic [     JOB_W-1:0] read_error_job,
    output logic [ RING_ID_W-1:0] read_error_ctx,
    output logic [AXI_ADDR_W-1:0] read_error_addr,
    // beats in issue order, a skipped beat stands for one that went out directly
    output logic                  beat_valid,
    output logic [AXI_DATA_W-1:0] beat_data,
    output logic                  beat_skip,
    input  logic                  beat_pop,
    // direct beats, two whole GLB rows each
    output logic                  direct_valid,
    output logic [AXI_DATA_W-1:0] direct_data,
    output logic [GLB_GROW_W-1:0] direct_row,
    input  logic                  direct_pop,
    output logic [      JOBS-1:0] job_busy          // the job still owns a slot or a queued beat
);

  localparam int unsigned ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned INDEX_W = $clog2(SLOTS);  // slot index into the per-slot flags
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned PENDING_W = $clog2(DIRECT_DEPTH + 2);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] beat;
    logic [AXI_DATA_W-1:0] data;
  } skid_entry_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic direct;
    logic [BEAT_W-1:0] len;
    logic [JOB_W-1:0] job;
  } order_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic skip;
    logic [JOB_W-1:0] job;
  } out_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [GLB_GROW_W-1:0] row;
    logic [JOB_W-1:0] job;
  } direct_entry_t;

  // Lowest set bit in two levels of eight, so the search is 16 selects deep rather than one per slot.
  function automatic logic [SLOT_W-1:0] first_set(input logic [SLOTS-1:0] bits);
    logic [63:0] padded;
    logic [7:0] group_any;
    logic [7:0][2:0] group_first;
    padded = 64'(bits);
    for (int g = 0; g < 8; g++) begin
      group_any[g]   = padded[8*g+:8] != '0;
      group_first[g] = '0;
      for (int i = 7; i >= 0; i--) if (padded[8*g+i]) group_first[g] = 3'(i);
    end
    first_set = '0;
    for (int g = 7; g >= 0; g--) if (group_any[g]) first_set = {3'(g), group_first[g]};
  endfunction

  // SLOT TABLE
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0][BEAT_W-1:0] slot_len;
  logic [SLOTS-1:0][JOB_W-1:0] slot_job;
  logic [SLOTS-1:0][RING_ID_W-1:0] slot_ctx;
  logic [SLOTS-1:0][BLOCK_W-1:0] slot_block;
  logic [SLOTS-1:0] slot_direct;
  logic [SLOTS-1:0][GLB_GROW_W-1:0] slot_row;
  logic [SLOTS-1:0][GLB_GROW_W-1:0] slot_step;
  logic [SLOTS-1:0][AXI_MAX_BEATS-1:0] written;
  logic [SLOTS-1:0][BEAT_W-1:0] received;
  logic [SLOTS-1:0] complete;
  logic [SLOTS-1:0] valid_next;
  logic slot_open;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      complete[s] = (written[s] | (8'hFE << slot_len[s])) == '1;
    end
  end

  // R INTAKE
  logic load_beat;
  logic fetch_beat;
  logic [SLOT_W-1:0] in_slot;
  logic [BEAT_W-1:0] in_beat;
  logic stage_valid;
  logic [SLOT_W-1:0] stage_slot;
  logic [BEAT_W-1:0] stage_beat;
  logic [AXI_DATA_W-1:0] stage_data;
  logic [ROB_BANK_W-1:0] stage_bank;
  logic [ROB_BANK_W-1:0] in_bank;

  assign load_beat = r_valid && r_ready && r_id < AXI_ID_W'(SLOTS);
  assign fetch_beat = r_valid && r_ready && r_id >= AXI_ID_W'(AXI_LOAD_SLOTS);
  assign in_slot = r_id[SLOT_W-1:0];
  assign in_beat = received[in_slot];
  assign in_bank = ROB_BANK_W'(r_id) + ROB_BANK_W'(in_beat);
  assign stage_bank = ROB_BANK_W'(stage_slot) + ROB_BANK_W'(stage_beat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_slot  <= '0;
      stage_beat  <= '0;
      fetch_valid <= 1'b0;
      fetch_last  <= '0;
      read_error  <= 1'b0;
    end else begin
      stage_valid <= load_beat;
      if (load_beat) begin
        stage_slot <= in_slot;
        stage_beat <= in_beat;
      end
      fetch_valid <= fetch_beat;
      fetch_last[0] <= fetch_beat && r_last && !r_id[0];
      fetch_last[1] <= fetch_beat && r_last && r_id[0];
      read_error <= load_beat && r_resp[1];
    end
  end

  // beat payloads and error details need no reset
  always_ff @(posedge clk) begin
    if (load_beat) stage_data <= r_data;
    if (fetch_beat) begin
      fetch_data <= r_data;
      fetch_beat_last <= r_last;
      fetch_id <= r_id[0];
      fetch_error <= r_resp[1];
    end
    if (load_beat && r_resp[1]) begin
      read_error_job  <= slot_job[in_slot];
      read_error_ctx  <= slot_ctx[in_slot];
      read_error_addr <= {slot_block[in_slot], OFFSET_W'(0)};
    end
  end

  // ISSUE ORDER
  order_entry_t order_in;
  order_entry_t head;
  logic order_empty;
  logic order_pop;
  logic [ORDER_W-1:0] order_count;

  assign order_in.slot = slot;
  assign order_in.direct = alloc_direct;
  assign order_in.len = alloc_len;
  assign order_in.job = alloc_job;

  cn_fifo #(
      .WIDTH($bits(order_entry_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (alloc),
      .push_data(order_in),
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (order_pop),
      .pop_data (head),
      .empty    (order_empty),
      .count    (order_count)
  );

  // Slots are handed out lowest first from a registered pick, so allocation never waits on the free logic.
  assign slot_free = slot_open && order_count != ORDER_W'(ORDER_DEPTH);

  // HEAD
  // The head walks the bursts in issue order. It reads the beats of other bursts and passes a skip for each beat
  // of a direct one, whether or not that beat has arrived, so the realigner keeps its row arithmetic.
  logic [BEAT_W-1:0] read_beat;
  logic head_drop;
  logic head_read;
  logic head_skip;
  logic head_last;
  logic head_free;
  logic out_credit;
  logic [ROB_BANK_W-1:0] head_bank;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic head_inflight;
  logic head_inflight_skip;
  logic [ROB_BANK_W-1:0] head_inflight_bank;
  logic [JOB_W-1:0] head_inflight_job;

  assign out_credit = 32'(out_count) + 32'(head_inflight) < OUT_DEPTH;
  assign head_drop = !order_empty && poison[head.job];
  assign head_read = !order_empty && !head_drop && !head.direct && written[head.slot][read_beat] && out_credit;
  assign head_skip = !order_empty && !head_drop && head.direct && out_credit;
  assign head_last = read_beat == head.len;
  assign head_free = head_read && head_last;
  assign order_pop = head_drop || ((head_read || head_skip) && head_last);
  assign head_bank = ROB_BANK_W'(head.slot) + ROB_BANK_W'(read_beat);

  // DRAIN
  // Complete direct slots of the oldest job go to the GLB in any order, so a later job never overtakes an earlier
  // one's rows. Complete slots of a poisoned job are freed here unread, held or not.
  logic [SLOTS-1:0] candidate;
  logic [SLOTS-1:0] choice;
  logic [SLOT_W-1:0] pick;
  logic drain_valid;
  logic [SLOT_W-1:0] drain_slot;
  logic [BEAT_W-1:0] drain_beat;
  logic [BEAT_W-1:0] drain_len;
  logic [JOB_W-1:0] drain_job;
  logic [GLB_GROW_W-1:0] drain_row;
  logic [GLB_GROW_W-1:0] drain_step;
  logic drain_drop;
  logic drain_read;
  logic drain_free;
  logic drain_select;
  logic direct_credit;
  logic [ROB_BANK_W-1:0] drain_bank;
  logic [$clog2(DIRECT_DEPTH+1)-1:0] direct_count;
  logic drain_inflight;
  logic [ROB_BANK_W-1:0] drain_inflight_bank;
  logic [JOB_W-1:0] drain_inflight_job;
  logic [GLB_GROW_W-1:0] drain_inflight_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        candidate[s] <= slot_valid[s] && complete[s] &&
            ((slot_direct[s] && slot_job[s] == oldest_job && !hold[oldest_job]) || poison[slot_job[s]]);
      end
    end
  end

  always_comb begin
    choice = candidate & slot_valid;
    if (drain_valid) choice[INDEX_W'(drain_slot)] = 1'b0;
  end

  assign pick = first_set(choice);
  assign direct_credit = 32'(direct_count) + 32'(drain_inflight) < DIRECT_DEPTH;
  assign drain_bank = ROB_BANK_W'(drain_slot) + ROB_BANK_W'(drain_beat);
  assign drain_drop = drain_valid && poison[drain_job];
  assign drain_read = drain_valid && !drain_drop && direct_credit && !(head_read && head_bank == drain_bank);
  assign drain_free = drain_drop || (drain_read && drain_beat == drain_len);
  assign drain_select = (!drain_valid || drain_free) && choice != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_valid <= 1'b0;
      drain_slot  <= '0;
      drain_beat  <= '0;
      drain_len   <= '0;
      drain_job   <= '0;
      drain_row   <= '0;
      drain_step  <= '0;
    end else begin
      if (drain_select) begin
        drain_valid <= 1'b1;
        drain_slot  <= pick;
        drain_beat  <= '0;
        drain_len   <= slot_len[pick];
        drain_job   <= slot_job[pick];
        drain_row   <= slot_row[pick];
        drain_step  <= slot_step[pick];
      end else if (drain_free) begin
        drain_valid <= 1'b0;
      end else if (drain_read) begin
        drain_beat <= drain_beat + 1'b1;
        drain_row  <= drain_row + drain_step;
      end
    end
  end

  // BANKS
  logic [ROB_BANKS-1:0] read_bank;
  logic [ROB_BANKS-1:0] skid_push;
  logic [ROB_BANKS-1:0] skid_pop;
  logic [ROB_BANKS-1:0] skid_full;
  logic [ROB_BANKS-1:0] skid_empty;
  logic [ROB_BANKS-1:0][$clog2(SKID_DEPTH+1)-1:0] skid_count;
  skid_entry_t [ROB_BANKS-1:0] skid_head;
  skid_entry_t stage_entry;
  logic [ROB_BANKS-1:0] bank_write;
  logic [ROB_BANKS-1:0] bypass;
  skid_entry_t [ROB_BANKS-1:0] write_entry;
  logic [ROB_BANKS-1:0][ROW_W-1:0] read_row;
  logic [ROB_BANKS-1:0][AXI_DATA_W-1:0] bank_rdata;
  logic ready_next;

  assign stage_entry.slot = stage_slot;
  assign stage_entry.beat = stage_beat;
  assign stage_entry.data = stage_data;

  for (genvar b = 0; b < ROB_BANKS; b++) begin : g_bank
    // Reads take the bank first, a queued write next, and a fresh beat goes straight in only when the skid is empty.
    assign read_bank[b] = (head_read && head_bank == ROB_BANK_W'(b)) || (drain_read && drain_bank == ROB_BANK_W'(b));
    assign read_row[b] = (head_read && head_bank == ROB_BANK_W'(b)) ? ROW_W'(head.slot) : ROW_W'(drain_slot);
    assign skid_pop[b] = !read_bank[b] && !skid_empty[b];
    assign bypass[b] = stage_valid && stage_bank == ROB_BANK_W'(b) && !read_bank[b] && skid_empty[b];
    assign skid_push[b] = stage_valid && stage_bank == ROB_BANK_W'(b) && !bypass[b];
    assign bank_write[b] = skid_pop[b] || bypass[b];
    assign write_entry[b] = skid_pop[b] ? skid_head[b] : stage_entry;

    cn_fifo #(
        .WIDTH($bits(skid_entry_t)),
        .DEPTH(SKID_DEPTH)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (skid_push[b]),
        .push_data(stage_entry),
        .full     (skid_full[b]),
        .pop      (skid_pop[b]),
        .pop_data (skid_head[b]),
        .empty    (skid_empty[b]),
        .count    (skid_count[b])
    );

    cn_ram_sp #(
        .WIDTH(AXI_DATA_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk  (clk),
        .ce   (read_bank[b] || bank_write[b]),
        .we   (bank_write[b]),
        .addr (read_bank[b] ? read_row[b] : ROW_W'(write_entry[b].slot)),
        .wdata(write_entry[b].data),
        .rdata(bank_rdata[b])
    );
  end

  // Ready looks two beats ahead: one beat may sit in the stage and one more may be accepted before the flag falls.
  always_comb begin
    ready_next = 1'b1;
    for (int b = 0; b < ROB_BANKS; b++) begin
      if (32'(skid_count[b]) + 32'(stage_valid && stage_bank == ROB_BANK_W'(b)) +
          32'(load_beat && in_bank == ROB_BANK_W'(b)) > SKID_DEPTH - 1)
        ready_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) r_ready <= 1'b0;
    else r_ready <= ready_next;
  end

  // OUTPUT QUEUES
  logic out_empty;
  logic out_pop;
  out_entry_t out_in;
  out_entry_t out_head;
  logic direct_empty;
  logic direct_drop;
  direct_entry_t direct_in;
  direct_entry_t direct_head;
  logic [JOBS-1:0][PENDING_W-1:0] direct_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_inflight <= 1'b0;
      head_inflight_skip <= 1'b0;
      head_inflight_bank <= '0;
      head_inflight_job <= '0;
      drain_inflight <= 1'b0;
      drain_inflight_bank <= '0;
      drain_inflight_job <= '0;
      drain_inflight_row <= '0;
    end else begin
      head_inflight <= head_read || head_skip;
      head_inflight_skip <= head_skip;
      head_inflight_bank <= head_bank;
      head_inflight_job <= head.job;
      drain_inflight <= drain_read;
      drain_inflight_bank <= drain_bank;
      drain_inflight_job <= drain_job;
      drain_inflight_row <= drain_row;
    end
  end

  assign out_in.data = head_inflight_skip ? '0 : bank_rdata[head_inflight_bank];
  assign out_in.skip = head_inflight_skip;
  assign out_in.job = head_inflight_job;

  cn_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (head_inflight),
      .push_data(out_in),
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  // beats of a poisoned job leave the queues on their own
  assign out_pop = !out_empty && (beat_pop || poison[out_head.job]);
  assign beat_valid = !out_empty && !poison[out_head.job];
  assign beat_data = out_head.data;
  assign beat_skip = out_head.skip;

  assign direct_in.data = bank_rdata[drain_inflight_bank];
  assign direct_in.row = drain_inflight_row;
  assign direct_in.job = drain_inflight_job;

  cn_fifo #(
      .WIDTH($bits(direct_entry_t)),
      .DEPTH(DIRECT_DEPTH)
  ) u_direct_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (drain_inflight),
      .push_data(direct_in),
      /* verilator lint_off PINCONNECTEMPTY */
      .full     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop      (direct_pop || direct_drop),
      .pop_data (direct_head),
      .empty    (direct_empty),
      .count    (direct_count)
  );

  assign direct_drop = !direct_empty && poison[direct_head.job];
  assign direct_valid = !direct_empty && !poison[direct_head.job];
  assign direct_data = direct_head.data;
  assign direct_row = direct_head.row;

  // JOB BUSY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_pending <= '0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        direct_pending[j] <= direct_pending[j] + PENDING_W'(drain_read && drain_job == JOB_W'(j)) -
            PENDING_W'(!direct_empty && (direct_pop || direct_drop) && direct_head.job == JOB_W'(j));
      end
    end
  end

  logic [JOBS-1:0][SLOTS-1:0] job_slots;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      for (int s = 0; s < SLOTS; s++) job_slots[j][s] = slot_valid[s] && slot_job[s] == JOB_W'(j);
      job_busy[j] = job_slots[j] != '0 || direct_pending[j] != '0 ||
          (!order_empty && head.job == JOB_W'(j)) || (head_inflight && head_inflight_job == JOB_W'(j)) ||
          (!out_empty && out_head.job == JOB_W'(j));
    end
  end

  // SLOT STATE
  always_comb begin
    valid_next = slot_valid;
    if (alloc) valid_next[INDEX_W'(slot)] = 1'b1;
    if (head_free) valid_next[INDEX_W'(head.slot)] = 1'b0;
    if (drain_free) valid_next[INDEX_W'(drain_slot)] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_valid <= '0;
      slot_len <= '0;
      slot_job <= '0;
      slot_ctx <= '0;
      slot_block <= '0;
      slot_direct <= '0;
      slot_row <= '0;
      slot_step <= '0;
      written <= '0;
      received <= '0;
      slot <= '0;
      slot_open <= 1'b0;
      read_beat <= '0;
    end else begin
      slot_valid <= valid_next;
      slot <= first_set(~valid_next);
      slot_open <= valid_next != '1;

      if (alloc) begin
        slot_len[slot] <= alloc_len;
        slot_job[slot] <= alloc_job;
        slot_ctx[slot] <= alloc_ctx;
        slot_block[slot] <= alloc_block;
        slot_direct[INDEX_W'(slot)] <= alloc_direct;
        slot_row[slot] <= alloc_row;
        slot_step[slot] <= alloc_step;
      end

      if (load_beat) received[in_slot] <= in_beat + 1'b1;
      for (int b = 0; b < ROB_BANKS; b++) begin
        if (bank_write[b]) written[write_entry[b].slot][write_entry[b].beat] <= 1'b1;
      end

      if (order_pop) read_beat <= '0;
      else if (head_read || head_skip) read_beat <= read_beat + 1'b1;

      if (head_free) begin
        written[head.slot]  <= '0;
        received[head.slot] <= '0;
      end
      if (drain_free) begin
        written[drain_slot]  <= '0;
        received[drain_slot] <= '0;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_flags;
  assign unused_flags = ^{skid_full, r_resp[0]};  // OKAY and EXOKAY differ only in bit 0
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
