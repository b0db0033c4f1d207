// Load job table with error and discard bookkeeping, and the two descriptor sequencers.
module cn_dma_load_ctrl
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    localparam int unsigned LOAD_STREAMS = 3
) (
    input  logic                              clk,
    input  logic                              rst_n,
           cn_load_if.dma                     load,
    input  cn_stream_cfg_t [LOAD_STREAMS-1:0] stream_cfg,
    // descriptors of the request and data walkers
    output logic           [             1:0] walk_valid,
    input  logic           [             1:0] walk_ready,
    output cn_walk_t       [             1:0] walk,
    // read errors from the reorder buffer
    input  logic                              read_error,
    input  logic           [       JOB_W-1:0] read_error_job,
    input  logic           [   RING_ID_W-1:0] read_error_ctx,
    input  logic           [  AXI_ADDR_W-1:0] read_error_addr,
    // job ends
    input  logic                              issue_end,        // burst builder passed a job end
    output logic                              end_allowed,
    input  logic                              job_end,          // oldest job has all rows in the banks
    output logic           [       JOB_W-1:0] oldest_job,
    output logic           [        JOBS-1:0] poison,
    output logic           [        JOBS-1:0] hold              // job of a context whose GLB writes wait
);

  // JOB TABLE
  logic [JOBS-1:0] entry_valid;
  logic [JOBS-1:0] entry_error;
  logic [JOBS-1:0] entry_kill;
  logic [JOBS-1:0] entry_prologue;
  logic [JOBS-1:0] entry_restore;
  logic [JOBS-1:0] entry_half;
  logic [JOBS-1:0][RING_ID_W-1:0] entry_ctx;
  logic [JOBS-1:0][TILE_LEVELS-1:0][7:0] entry_tile;
  logic [JOBS-1:0][AXI_ADDR_W-1:0] entry_restore_dram;  // restore_cfg bases taken at accept
  logic [JOBS-1:0][GLB_GROW_W-1:0] entry_restore_row;
  logic [JOB_W-1:0] alloc_ptr;
  logic [JOB_W-1:0] done_ptr;
  logic [JOB_W:0] job_count;
  logic [JOB_W:0] pending_ends;
  logic accept;
  logic running;  // low in reset, so no job is taken then

  assign accept = load.job_valid && load.job_ready;
  assign load.job_ready = running && job_count != (JOB_W + 1)'(JOBS);
  assign load.idle = job_count == '0;
  assign poison = entry_error | entry_kill;

  always_comb begin
    for (int j = 0; j < JOBS; j++) hold[j] = entry_valid[j] && load.write_hold[entry_ctx[j]];
  end
  assign end_allowed = pending_ends != '0;
  assign oldest_job = done_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_error <= '0;
      entry_kill <= '0;
      entry_prologue <= '0;
      entry_restore <= '0;
      entry_half <= '0;
      entry_ctx <= '0;
      entry_tile <= '0;
      alloc_ptr <= '0;
      done_ptr <= '0;
      job_count <= '0;
      pending_ends <= '0;
    end else begin
      if (accept) begin
        entry_valid[alloc_ptr] <= 1'b1;
        entry_error[alloc_ptr] <= 1'b0;
        entry_kill[alloc_ptr] <= 1'b0;
        entry_prologue[alloc_ptr] <= load.job_prologue;
        entry_restore[alloc_ptr] <= load.job_restore;
        entry_half[alloc_ptr] <= load.job_half;
        entry_ctx[alloc_ptr] <= load.job_ctx;
        entry_tile[alloc_ptr] <= load.job_tile;
        alloc_ptr <= alloc_ptr + 1'b1;
      end

      // errors and discards mark every job of the context already accepted
      for (int j = 0; j < JOBS; j++) begin
        if (entry_valid[j] && read_error && entry_ctx[j] == read_error_ctx) entry_error[j] <= 1'b1;
        if (entry_valid[j] && load.discard && entry_ctx[j] == load.discard_ctx) entry_kill[j] <= 1'b1;
      end

      if (job_end) begin
        entry_valid[done_ptr] <= 1'b0;
        entry_error[done_ptr] <= 1'b0;
        entry_kill[done_ptr] <= 1'b0;
        done_ptr <= done_ptr + 1'b1;
      end
      job_count <= job_count + (JOB_W + 1)'(accept) - (JOB_W + 1)'(job_end);
      pending_ends <= pending_ends + (JOB_W + 1)'(issue_end) - (JOB_W + 1)'(job_end);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // read only for restore jobs, which set them at accept
  always_ff @(posedge clk) begin
    if (accept) begin
      entry_restore_dram[alloc_ptr] <= load.restore_cfg.dram_base;
      entry_restore_row[alloc_ptr]  <= load.restore_cfg.glb_base;
    end
  end

  // COMPLETION AND ERROR PULSES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load.done <= 1'b0;
      load.done_error <= 1'b0;
      load.done_ctx <= '0;
      load.error <= 1'b0;
      load.error_ctx <= '0;
      load.error_addr <= '0;
    end else begin
      load.done <= job_end && !entry_kill[done_ptr];
      load.done_error <= job_end && entry_error[done_ptr];
      load.done_ctx <= entry_ctx[done_ptr];
      load.error <= read_error && !entry_error[read_error_job];
      if (read_error && !entry_error[read_error_job]) begin
        load.error_ctx  <= read_error_ctx;
        load.error_addr <= read_error_addr;
      end
    end
  end

  // SEQUENCERS
  // The request walker runs ahead of the data walker by up to the reorder buffer, so each has its own sequencer.
  for (genvar w = 0; w < 2; w++) begin : g_seq
    cn_dma_load_seq u_seq (
        .clk           (clk),
        .rst_n         (rst_n),
        .stream_cfg    (stream_cfg),
        .accept        (accept),
        .entry_prologue(entry_prologue),
        .entry_restore (entry_restore),
        .restore_cfg   (load.restore_cfg),
        .restore_dram  (entry_restore_dram),
        .restore_row   (entry_restore_row),
        .entry_half    (entry_half),
        .entry_ctx     (entry_ctx),
        .entry_tile    (entry_tile),
        .poison        (poison),
        .walk_valid    (walk_valid[w]),
        .walk_ready    (walk_ready[w]),
        .walk          (walk[w])
    );
  end

endmodule
