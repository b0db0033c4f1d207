// Read reorder buffer: 62 slots of eight beats in eight one-port banks, drained in issue order.
module cn_dma_rob
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    localparam int unsigned SLOTS = AXI_LOAD_SLOTS,
    localparam int unsigned SKID_DEPTH = 3,
    localparam int unsigned OUT_DEPTH = 4,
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
    input  logic [      JOBS-1:0] poison,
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
    // beats in issue order
    output logic                  beat_valid,
    output logic [AXI_DATA_W-1:0] beat_data,
    output logic [     JOB_W-1:0] beat_job,
    input  logic                  beat_pop,
    output logic [      JOBS-1:0] job_busy,         // the job still owns a slot or a queued beat
    output logic                  empty
);

  localparam int unsigned ROW_W = $clog2(BANK_ROWS);

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [BEAT_W-1:0] beat;
    logic [AXI_DATA_W-1:0] data;
  } skid_entry_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [JOB_W-1:0] job;
  } out_entry_t;

  // SLOT TABLE
  logic [SLOTS-1:0][BEAT_W-1:0] slot_len;
  logic [SLOTS-1:0][JOB_W-1:0] slot_job;
  logic [SLOTS-1:0][RING_ID_W-1:0] slot_ctx;
  logic [SLOTS-1:0][BLOCK_W-1:0] slot_block;
  logic [SLOTS-1:0][AXI_MAX_BEATS-1:0] written;
  logic [SLOTS-1:0][BEAT_W-1:0] received;
  logic [SLOT_W-1:0] alloc_ptr;
  logic [SLOT_W-1:0] head_ptr;
  logic [SLOT_W:0] used;
  logic [BEAT_W-1:0] read_beat;
  logic head_valid;
  logic head_drop;
  logic head_complete;
  logic [AXI_MAX_BEATS-1:0] head_mask;
  logic free_head;
  logic read_issue;
  logic read_last;

  assign slot = alloc_ptr;
  assign slot_free = used != (SLOT_W + 1)'(SLOTS);
  assign empty = used == '0;
  assign head_valid = used != '0;
  assign head_drop = head_valid && poison[slot_job[head_ptr]];
  assign head_mask = ~(8'hFE << slot_len[head_ptr]);
  assign head_complete = (written[head_ptr] & head_mask) == head_mask;
  assign read_last = read_beat == slot_len[head_ptr];

  // R INTAKE
  logic load_beat;
  logic fetch_beat;
  logic [BEAT_W-1:0] in_beat;
  logic stage_valid;
  logic [SLOT_W-1:0] stage_slot;
  logic [BEAT_W-1:0] stage_beat;
  logic [AXI_DATA_W-1:0] stage_data;
  logic [ROB_BANK_W-1:0] stage_bank;
  logic [ROB_BANK_W-1:0] in_bank;

  assign load_beat = r_valid && r_ready && r_id < AXI_ID_W'(SLOTS);
  assign fetch_beat = r_valid && r_ready && r_id >= AXI_ID_W'(SLOTS);
  assign in_beat = received[r_id[SLOT_W-1:0]];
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
        stage_slot <= r_id[SLOT_W-1:0];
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
      read_error_job  <= slot_job[r_id[SLOT_W-1:0]];
      read_error_ctx  <= slot_ctx[r_id[SLOT_W-1:0]];
      read_error_addr <= {slot_block[r_id[SLOT_W-1:0]], OFFSET_W'(0)};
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
  logic [ROB_BANKS-1:0][AXI_DATA_W-1:0] bank_rdata;
  logic [ROB_BANK_W-1:0] read_bank_index;
  logic ready_next;

  assign stage_entry.slot = stage_slot;
  assign stage_entry.beat = stage_beat;
  assign stage_entry.data = stage_data;
  assign read_bank_index  = ROB_BANK_W'(head_ptr) + ROB_BANK_W'(read_beat);

  for (genvar b = 0; b < ROB_BANKS; b++) begin : g_bank
    // Reads take the bank first, a queued write next, and a fresh beat goes straight in only when the skid is empty.
    assign read_bank[b] = read_issue && read_bank_index == ROB_BANK_W'(b);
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
        .addr (read_bank[b] ? ROW_W'(head_ptr) : ROW_W'(write_entry[b].slot)),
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

  // READ SIDE
  logic inflight_valid;
  logic [ROB_BANK_W-1:0] inflight_bank;
  logic [JOB_W-1:0] inflight_job;
  logic out_full;
  logic out_empty;
  logic out_pop;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  out_entry_t out_in;
  out_entry_t out_head;

  assign read_issue = head_valid && !head_drop && written[head_ptr][read_beat] &&
      32'(out_count) + 32'(inflight_valid) < OUT_DEPTH;
  assign free_head = (read_issue && read_last) || (head_drop && head_complete);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_valid <= 1'b0;
      inflight_bank  <= '0;
      inflight_job   <= '0;
    end else begin
      inflight_valid <= read_issue;
      inflight_bank  <= read_bank_index;
      inflight_job   <= slot_job[head_ptr];
    end
  end

  assign out_in.data = bank_rdata[inflight_bank];
  assign out_in.job  = inflight_job;

  cn_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (inflight_valid),
      .push_data(out_in),
      .full     (out_full),
      .pop      (out_pop),
      .pop_data (out_head),
      .empty    (out_empty),
      .count    (out_count)
  );

  // beats of a poisoned job leave the queue on their own
  assign out_pop = !out_empty && (beat_pop || poison[out_head.job]);
  assign beat_valid = !out_empty && !poison[out_head.job];
  assign beat_data = out_head.data;
  assign beat_job = out_head.job;

  always_comb begin
    job_busy = '0;
    if (head_valid) job_busy[slot_job[head_ptr]] = 1'b1;
    if (inflight_valid) job_busy[inflight_job] = 1'b1;
    if (!out_empty) job_busy[out_head.job] = 1'b1;
  end

  // SLOT STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_len <= '0;
      slot_job <= '0;
      slot_ctx <= '0;
      slot_block <= '0;
      written <= '0;
      received <= '0;
      alloc_ptr <= '0;
      head_ptr <= '0;
      used <= '0;
      read_beat <= '0;
    end else begin
      if (alloc) begin
        slot_len[alloc_ptr] <= alloc_len;
        slot_job[alloc_ptr] <= alloc_job;
        slot_ctx[alloc_ptr] <= alloc_ctx;
        slot_block[alloc_ptr] <= alloc_block;
        alloc_ptr <= alloc_ptr == SLOT_W'(SLOTS - 1) ? '0 : alloc_ptr + 1'b1;
      end

      if (load_beat) received[r_id[SLOT_W-1:0]] <= in_beat + 1'b1;
      for (int b = 0; b < ROB_BANKS; b++) begin
        if (bank_write[b]) written[write_entry[b].slot][write_entry[b].beat] <= 1'b1;
      end

      if (read_issue) read_beat <= read_last ? '0 : read_beat + 1'b1;
      if (free_head) begin
        written[head_ptr] <= '0;
        received[head_ptr] <= '0;
        read_beat <= '0;
        head_ptr <= head_ptr == SLOT_W'(SLOTS - 1) ? '0 : head_ptr + 1'b1;
      end
      used <= used + (SLOT_W + 1)'(alloc) - (SLOT_W + 1)'(free_head);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_flags;
  assign unused_flags = ^{skid_full, out_full, r_resp[0]};  // OKAY and EXOKAY differ only in bit 0
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
