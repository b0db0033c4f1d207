// DMA: tile loads through a reorder buffer into the GLB, tile stores back to DRAM, command fetches.
module cn_dma
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    parameter int unsigned ROB_SLOTS = AXI_LOAD_SLOTS,  // at most 62
    parameter int unsigned ROB_ORDER_DEPTH = ROB_ORDER_ENTRIES,
    parameter int unsigned WRITE_BURSTS = AXI_MAX_WRITES  // write bursts awaiting B
) (
    input logic             clk,
    input logic             rst_n,
          cn_axi_if.master  axi,
          cn_fetch_if.dma   fetch,
          cn_load_if.dma    load,
          cn_store_if.dma   store,
          cn_cfg_if.unit    cfg,
          cn_glb_dma_if.dma glb
);

  // CONFIGURATION
  cn_stream_cfg_t [2:0] load_stream;
  cn_stream_cfg_t store_stream;

  cn_dma_cfg u_cfg (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .load_stream (load_stream),
      .store_stream(store_stream)
  );

  // LOAD ENGINE
  logic [1:0] load_walk_valid;
  logic [1:0] load_walk_ready;
  cn_walk_t [1:0] load_walk;
  logic [JOBS-1:0] poison;
  logic [JOBS-1:0] hold;
  logic [JOB_W-1:0] oldest_job;
  logic read_error;
  logic [JOB_W-1:0] read_error_job;
  logic [RING_ID_W-1:0] read_error_ctx;
  logic [AXI_ADDR_W-1:0] read_error_addr;
  logic issue_end;
  logic end_allowed;
  logic job_end;
  logic load_chunk_valid;
  cn_chunk_t load_chunk;
  logic load_chunk_pop;
  logic request_chunk_valid;
  cn_chunk_t request_chunk;
  logic data_block_valid;
  cn_block_t data_block;
  logic block_valid;
  cn_block_t block;
  logic block_pop;
  logic slot_free;
  logic [SLOT_W-1:0] slot;
  logic alloc;
  logic [BEAT_W-1:0] alloc_len;
  logic [JOB_W-1:0] alloc_job;
  logic [RING_ID_W-1:0] alloc_ctx;
  logic [BLOCK_W-1:0] alloc_block;
  logic alloc_direct;
  logic [GLB_GROW_W-1:0] alloc_row;
  logic [GLB_GROW_W-1:0] alloc_step;
  logic beat_skip;
  logic direct_valid;
  logic [AXI_DATA_W-1:0] direct_data;
  logic [GLB_GROW_W-1:0] direct_row;
  logic direct_pop;
  logic [1:0] fetch_last;
  logic beat_valid;
  logic [AXI_DATA_W-1:0] beat_data;
  logic beat_pop;
  logic [JOBS-1:0] job_busy;

  cn_dma_load_ctrl u_load_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (load),
      .stream_cfg     (load_stream),
      .walk_valid     (load_walk_valid),
      .walk_ready     (load_walk_ready),
      .walk           (load_walk),
      .read_error     (read_error),
      .read_error_job (read_error_job),
      .read_error_ctx (read_error_ctx),
      .read_error_addr(read_error_addr),
      .issue_end      (issue_end),
      .end_allowed    (end_allowed),
      .job_end        (job_end),
      .oldest_job     (oldest_job),
      .poison         (poison),
      .hold           (hold)
  );

  // The request walker issues blocks and the data walker, behind it, feeds the realigner the same walk as chunks.
  cn_dma_walk u_request_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .walk_valid (load_walk_valid[0]),
      .walk_ready (load_walk_ready[0]),
      .walk       (load_walk[0]),
      .poison     (poison),
      .chunk_valid(request_chunk_valid),
      .chunk      (request_chunk),
      .chunk_pop  (request_chunk_valid),
      /* verilator lint_off PINCONNECTEMPTY */
      .chunk_full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .block_valid(block_valid),
      .block      (block),
      .block_pop  (block_pop)
  );

  cn_dma_walk u_data_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .walk_valid (load_walk_valid[1]),
      .walk_ready (load_walk_ready[1]),
      .walk       (load_walk[1]),
      .poison     (poison),
      .chunk_valid(load_chunk_valid),
      .chunk      (load_chunk),
      .chunk_pop  (load_chunk_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .chunk_full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .block_valid(data_block_valid),
      .block      (data_block),
      .block_pop  (data_block_valid)
  );

  cn_dma_read_issue u_read_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .block_valid    (block_valid),
      .block          (block),
      .block_pop      (block_pop),
      .poison         (poison),
      .issue_end      (issue_end),
      .slot_free      (slot_free),
      .slot           (slot),
      .alloc          (alloc),
      .alloc_len      (alloc_len),
      .alloc_job      (alloc_job),
      .alloc_ctx      (alloc_ctx),
      .alloc_block    (alloc_block),
      .alloc_direct   (alloc_direct),
      .alloc_row      (alloc_row),
      .alloc_step     (alloc_step),
      .fetch_req_valid(fetch.req_valid),
      .fetch_req_ready(fetch.req_ready),
      .fetch_req_addr (fetch.req_addr),
      .fetch_req_beats(fetch.req_beats),
      .fetch_req_id   (fetch.req_id),
      .fetch_last     (fetch_last),
      .ar_valid       (axi.ar_valid),
      .ar_ready       (axi.ar_ready),
      .ar_id          (axi.ar_id),
      .ar_addr        (axi.ar_addr),
      .ar_len         (axi.ar_len),
      .ar_size        (axi.ar_size),
      .ar_burst       (axi.ar_burst)
  );

  cn_dma_rob #(
      .SLOTS      (ROB_SLOTS),
      .ORDER_DEPTH(ROB_ORDER_DEPTH)
  ) u_rob (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_free      (slot_free),
      .slot           (slot),
      .alloc          (alloc),
      .alloc_len      (alloc_len),
      .alloc_job      (alloc_job),
      .alloc_ctx      (alloc_ctx),
      .alloc_block    (alloc_block),
      .alloc_direct   (alloc_direct),
      .alloc_row      (alloc_row),
      .alloc_step     (alloc_step),
      .poison         (poison),
      .hold           (hold),
      .oldest_job     (oldest_job),
      .r_valid        (axi.r_valid),
      .r_ready        (axi.r_ready),
      .r_id           (axi.r_id),
      .r_data         (axi.r_data),
      .r_resp         (axi.r_resp),
      .r_last         (axi.r_last),
      .fetch_valid    (fetch.rsp_valid),
      .fetch_data     (fetch.rsp_data),
      .fetch_beat_last(fetch.rsp_last),
      .fetch_id       (fetch.rsp_id),
      .fetch_error    (fetch.rsp_error),
      .fetch_last     (fetch_last),
      .read_error     (read_error),
      .read_error_job (read_error_job),
      .read_error_ctx (read_error_ctx),
      .read_error_addr(read_error_addr),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .beat_skip      (beat_skip),
      .beat_pop       (beat_pop),
      .direct_valid   (direct_valid),
      .direct_data    (direct_data),
      .direct_row     (direct_row),
      .direct_pop     (direct_pop),
      .job_busy       (job_busy)
  );

  cn_dma_realign u_realign (
      .clk           (clk),
      .rst_n         (rst_n),
      .chunk_valid   (load_chunk_valid),
      .chunk         (load_chunk),
      .chunk_pop     (load_chunk_pop),
      .beat_valid    (beat_valid),
      .beat_data     (beat_data),
      .beat_skip     (beat_skip),
      .beat_pop      (beat_pop),
      .direct_valid  (direct_valid),
      .direct_data   (direct_data),
      .direct_row    (direct_row),
      .direct_pop    (direct_pop),
      .poison        (poison),
      .hold          (hold),
      .job_busy      (job_busy),
      .end_allowed   (end_allowed),
      .job_end       (job_end),
      .glb_wr_valid  (glb.wr_valid),
      .glb_wr_ready  (glb.wr_ready),
      .glb_wr_addr   (glb.wr_addr),
      .glb_wr_data   (glb.wr_data),
      .glb_wr_lane_we(glb.wr_lane_we),
      .glb_wr_idle   (glb.wr_idle)
  );

  // STORE ENGINE
  logic store_walk_valid;
  logic store_walk_ready;
  cn_walk_t store_walk;
  logic read_walk_valid;
  logic read_walk_ready;
  cn_walk_t read_walk;
  logic store_chunk_valid;
  cn_chunk_t store_chunk;
  logic store_chunk_pop;
  logic store_block_valid;
  cn_block_t store_block;
  logic pair_valid;
  logic [AXI_DATA_W-1:0] pair_data;
  logic pair_run_last;
  logic pair_error;
  logic [GLB_GROW_W-1:0] pair_error_row;
  logic pair_pop;
  logic piece_valid;
  logic piece_ready;
  cn_piece_t piece;
  logic store_accept;
  logic [3:0] store_jobs;

  cn_dma_store_ctrl u_store_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .stream_cfg(store_stream),
      .job_valid (store.job_valid),
      .job_ready (store.job_ready),
      .job_tile  (store.job_tile),
      .job_half  (store.job_half),
      .job_ctx   (store.job_ctx),
      .job_save  (store.job_save),
      .save_cfg  (store.save_cfg),
      .walk_valid(store_walk_valid),
      .walk_ready(store_walk_ready),
      .walk      (store_walk),
      .read_valid(read_walk_valid),
      .read_ready(read_walk_ready),
      .read_walk (read_walk)
  );

  cn_dma_walk #(
      .ELEMENT_PAD(1'b0)
  ) u_store_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .walk_valid (store_walk_valid),
      .walk_ready (store_walk_ready),
      .walk       (store_walk),
      .poison     ('0),
      .chunk_valid(store_chunk_valid),
      .chunk      (store_chunk),
      .chunk_pop  (store_chunk_pop),
      /* verilator lint_off PINCONNECTEMPTY */
      .chunk_full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .block_valid(store_block_valid),
      .block      (store_block),
      .block_pop  (store_block_valid)
  );

  cn_dma_store_read u_store_read (
      .clk             (clk),
      .rst_n           (rst_n),
      .walk_valid      (read_walk_valid),
      .walk_ready      (read_walk_ready),
      .walk            (read_walk),
      .glb_rd_valid    (glb.rd_valid),
      .glb_rd_ready    (glb.rd_ready),
      .glb_rd_row_valid(glb.rd_row_valid),
      .glb_rd_addr     (glb.rd_addr),
      .glb_rsp_valid   (glb.rsp_valid),
      .glb_rsp_data    (glb.rsp_data),
      .glb_rsp_err     (glb.rsp_err),
      .read_done       (store.read_done),
      .pair_valid      (pair_valid),
      .pair_data       (pair_data),
      .pair_run_last   (pair_run_last),
      .pair_error      (pair_error),
      .pair_error_row  (pair_error_row),
      .pair_pop        (pair_pop)
  );

  cn_dma_store_align u_store_align (
      .clk           (clk),
      .rst_n         (rst_n),
      .chunk_valid   (store_chunk_valid),
      .chunk         (store_chunk),
      .chunk_pop     (store_chunk_pop),
      .pair_valid    (pair_valid),
      .pair_data     (pair_data),
      .pair_run_last (pair_run_last),
      .pair_error    (pair_error),
      .pair_error_row(pair_error_row),
      .pair_pop      (pair_pop),
      .piece_valid   (piece_valid),
      .piece_ready   (piece_ready),
      .piece         (piece)
  );

  cn_dma_write #(
      .ACK_DEPTH(WRITE_BURSTS)
  ) u_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .piece_valid(piece_valid),
      .piece_ready(piece_ready),
      .piece      (piece),
      .ack_done   (store.ack_done),
      .ack_error  (store.ack_error),
      .error_addr (store.error_addr),
      .error_code (store.error_code),
      .aw_valid   (axi.aw_valid),
      .aw_ready   (axi.aw_ready),
      .aw_id      (axi.aw_id),
      .aw_addr    (axi.aw_addr),
      .aw_len     (axi.aw_len),
      .aw_size    (axi.aw_size),
      .aw_burst   (axi.aw_burst),
      .w_valid    (axi.w_valid),
      .w_ready    (axi.w_ready),
      .w_data     (axi.w_data),
      .w_strb     (axi.w_strb),
      .w_last     (axi.w_last),
      .b_valid    (axi.b_valid),
      .b_ready    (axi.b_ready),
      .b_id       (axi.b_id),
      .b_resp     (axi.b_resp)
  );

  // STORE IDLE
  assign store_accept = store.job_valid && store.job_ready;
  assign store.idle   = store_jobs == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) store_jobs <= '0;
    else store_jobs <= store_jobs + 4'(store_accept) - 4'(store.ack_done);
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_store_block;
  assign unused_store_block = ^{store_block, request_chunk, data_block};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
