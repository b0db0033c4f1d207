// Burst builder, reorder-slot allocation and the AR channel shared with command fetches.
module cn_dma_read_issue
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    localparam int unsigned QUEUE_DEPTH = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // blocks from the walker
    input  logic                       block_valid,
    input  cn_block_t                  block,
    output logic                       block_pop,
    input  logic      [      JOBS-1:0] poison,
    output logic                       issue_end,
    // slot allocation
    input  logic                       slot_free,
    input  logic      [    SLOT_W-1:0] slot,
    output logic                       alloc,
    output logic      [    BEAT_W-1:0] alloc_len,
    output logic      [     JOB_W-1:0] alloc_job,
    output logic      [ RING_ID_W-1:0] alloc_ctx,
    output logic      [   BLOCK_W-1:0] alloc_block,
    output logic                       alloc_direct,
    output logic      [GLB_GROW_W-1:0] alloc_row,
    output logic      [GLB_GROW_W-1:0] alloc_step,
    // command fetch
    input  logic                       fetch_req_valid,
    output logic                       fetch_req_ready,
    input  logic      [AXI_ADDR_W-1:0] fetch_req_addr,
    input  logic      [           3:0] fetch_req_beats,
    input  logic                       fetch_req_id,
    input  logic      [           1:0] fetch_last,       // last beat of ARID 62 or 63
    // AR channel
    output logic                       ar_valid,
    input  logic                       ar_ready,
    output logic      [  AXI_ID_W-1:0] ar_id,
    output logic      [AXI_ADDR_W-1:0] ar_addr,
    output logic      [           7:0] ar_len,
    output logic      [           2:0] ar_size,
    output logic      [           1:0] ar_burst
);

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [BLOCK_W-1:0] block;
    logic [BEAT_W-1:0]  len;
  } ar_entry_t;

  // OPEN BURST
  logic open_valid;
  logic [BLOCK_W-1:0] open_block;
  logic [BLOCK_W-1:0] open_next;
  logic [BEAT_W-1:0] open_len;
  logic [JOB_W-1:0] open_job;
  logic [RING_ID_W-1:0] open_ctx;
  logic open_direct;  // every block so far is direct, at rows open_row + k * open_step
  logic [GLB_GROW_W-1:0] open_row;
  logic [GLB_GROW_W-1:0] open_step;
  logic [GLB_GROW_W-1:0] open_last_row;
  logic [GLB_GROW_W-1:0] row_step;
  logic mergeable;
  logic close_wanted;
  logic close_drop;
  logic close_done;
  logic take_block;
  logic extend;
  logic queue_full;
  logic queue_empty;
  logic queue_pop;
  ar_entry_t queue_head;
  ar_entry_t queue_in;

  always_comb begin
    mergeable = open_valid && block_valid && !block.last && block.job == open_job && block.block == open_next &&
        open_len != '1 && block.block[PAGE_BLOCKS_W-1:0] != '0;
    close_wanted = open_valid && (open_len == '1 || (block_valid && !mergeable));
    close_drop = poison[open_job];
    close_done = close_wanted && (close_drop || (slot_free && !queue_full));
    alloc = close_wanted && !close_drop && slot_free && !queue_full;

    extend = mergeable && !close_wanted;
    take_block = block_valid && (extend || !open_valid || close_done);
    block_pop = take_block;
    issue_end = take_block && block.last;

    queue_in.slot = slot;
    queue_in.block = open_block;
    queue_in.len = open_len;
  end

  assign alloc_len   = open_len;
  assign alloc_job   = open_job;
  assign alloc_ctx   = open_ctx;
  assign alloc_block = open_block;
  assign alloc_direct = open_direct;
  assign alloc_row = open_row;
  assign alloc_step = open_step;
  assign row_step = block.row - open_last_row;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_block <= '0;
      open_next  <= '0;
      open_len   <= '0;
      open_job   <= '0;
      open_ctx   <= '0;
      open_direct <= 1'b0;
      open_row <= '0;
      open_step <= '0;
      open_last_row <= '0;
    end else begin
      if (close_done) open_valid <= 1'b0;
      if (take_block && extend) begin
        open_len  <= open_len + 1'b1;
        open_next <= open_next + 1'b1;
        open_last_row <= block.row;
        if (open_len == '0) open_step <= row_step;
        if (!block.direct || (open_len != '0 && row_step != open_step)) open_direct <= 1'b0;
      end else if (take_block && !block.last) begin
        open_valid <= 1'b1;
        open_block <= block.block;
        open_next  <= block.block + 1'b1;
        open_len   <= '0;
        open_job   <= block.job;
        open_ctx   <= block.ctx;
        open_direct <= block.direct;
        open_row <= block.row;
        open_step <= '0;
        open_last_row <= block.row;
      end
    end
  end

  cn_fifo #(
      .WIDTH($bits(ar_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (alloc),
      .push_data(queue_in),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // AR CHANNEL
  // Fetches win the channel whenever it is free, so ring entries and descriptors never queue behind tile loads.
  logic [1:0] fetch_busy;
  logic ar_free;
  logic fetch_take;
  logic running;  // low in reset, so no fetch is taken then

  assign ar_free = !ar_valid || ar_ready;
  assign fetch_req_ready = running && ar_free && !fetch_busy[fetch_req_id];
  assign fetch_take = fetch_req_valid && fetch_req_ready;
  assign queue_pop = ar_free && !fetch_take && !queue_empty;
  assign ar_size = 3'd5;
  assign ar_burst = 2'b01;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar_id <= '0;
      ar_addr <= '0;
      ar_len <= '0;
      fetch_busy <= '0;
      running <= 1'b0;
    end else begin
      running <= 1'b1;
      if (fetch_take) begin
        ar_valid <= 1'b1;
        ar_id <= fetch_req_id ? AXI_FETCH_ID1 : AXI_FETCH_ID0;
        ar_addr <= fetch_req_addr;
        ar_len <= 8'(fetch_req_beats) - 1'b1;
      end else if (queue_pop) begin
        ar_valid <= 1'b1;
        ar_id <= AXI_ID_W'(queue_head.slot);
        ar_addr <= {queue_head.block, OFFSET_W'(0)};
        ar_len <= 8'(queue_head.len);
      end else if (ar_ready) begin
        ar_valid <= 1'b0;
      end

      for (int i = 0; i < 2; i++) begin
        if (fetch_take && fetch_req_id == 1'(i)) fetch_busy[i] <= 1'b1;
        else if (fetch_last[i]) fetch_busy[i] <= 1'b0;
      end
    end
  end

endmodule
