// Store job queue and per-job setup feeding the DMA-side walker and the GLB row reader.
module cn_dma_store_ctrl
  import cn_pkg::*;
  import cn_dma_pkg::*;
#(
    localparam int unsigned JOB_DEPTH = 4
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
           cn_cfg_if.unit                         cfg,
    input  cn_stream_cfg_t                        stream_cfg,
    input  logic                                  job_valid,
    output logic                                  job_ready,
    input  logic           [TILE_LEVELS-1:0][7:0] job_tile,
    input  logic                                  job_half,
    input  logic           [  RING_ID_W-1:0]      job_ctx,
    input  logic                                  job_save,
    input  cn_stream_cfg_t                        save_cfg,
    output logic                                  walk_valid,
    input  logic                                  walk_ready,
    output cn_walk_t                              walk,
    output logic                                  read_valid,
    input  logic                                  read_ready,
    output cn_walk_t                              read_walk
);

  typedef struct packed {
    logic [TILE_LEVELS-1:0][7:0] tile;
    logic half;
    logic [RING_ID_W-1:0] ctx;
    logic save;
    logic [AXI_ADDR_W-1:0] save_dram;  // save_cfg bases taken at accept
    logic [GLB_GROW_W-1:0] save_row;
  } job_t;

  typedef enum logic [1:0] {
    STORE_IDLE,
    STORE_WAIT,
    STORE_PUSH,
    STORE_END
  } store_state_e;

  job_t job_in;
  job_t job;
  logic job_empty;
  logic job_full;
  logic job_pop;
  store_state_e state;
  logic setup_start;
  logic setup_done;
  cn_walk_t setup_walk;
  logic both_ready;
  logic running;  // low in reset, so no job is taken then
  cn_stream_cfg_t job_cfg;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  assign job_in.tile = job_tile;
  assign job_in.half = job_half;
  assign job_in.ctx  = job_ctx;
  assign job_in.save = job_save;
  assign job_in.save_dram = save_cfg.dram_base;
  assign job_in.save_row = save_cfg.glb_base;
  assign job_ready   = running && !job_full;

  cn_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (job_valid && job_ready),
      .push_data(job_in),
      .full     (job_full),
      .pop      (job_pop),
      .pop_data (job),
      .empty    (job_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // POOLED ROW TILES
  // ==========================================================================
  // With pooling across row tiles the first row tile stores fewer pooled
  // pixels and the last one more. Level 3 of the stream walks the pixels.
  localparam int unsigned DW_POOL_GEOMETRY = DW_CLUSTER + 1;

  logic [ 3:0] shadow_edges;  // rows left out first and added last
  logic        shadow_rows;
  logic [ 7:0] shadow_row_last;
  logic [ 7:0] shadow_width_m1;
  logic [ 3:0] edges;
  logic        rows_on;
  logic [ 7:0] row_last;
  logic [ 7:0] width_m1;
  logic [15:0] skip_pixels;
  logic [15:0] extra_pixels;
  logic [GLB_GROW_W-1:0] skip_rows;
  logic [AXI_ADDR_W-1:0] skip_bytes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_edges <= '0;
      shadow_rows <= 1'b0;
      shadow_row_last <= '0;
      shadow_width_m1 <= '0;
      edges <= '0;
      rows_on <= 1'b0;
      row_last <= '0;
      width_m1 <= '0;
    end else begin
      if (cfg.valid && cfg.addr == CFG_ADDR_W'(DW_HEADER)) shadow_edges <= cfg.data[15:12];
      if (cfg.valid && cfg.addr == CFG_ADDR_W'(DW_FLAGS)) shadow_rows <= cfg.data[3] && cfg.data[23];
      if (cfg.valid && cfg.addr == CFG_ADDR_W'(DW_TILES)) shadow_row_last <= cfg.data[15:8];
      if (cfg.valid && cfg.addr == CFG_ADDR_W'(DW_POOL_GEOMETRY)) shadow_width_m1 <= cfg.data[23:16];
      if (cfg.commit_store) begin
        edges <= shadow_edges;
        rows_on <= shadow_rows;
        row_last <= shadow_row_last;
        width_m1 <= shadow_width_m1;
      end
    end
  end

  // The products settle in the cycles after the commit, long before a store job.
  always_ff @(posedge clk) begin
    skip_pixels  <= 16'(edges[1:0]) * (16'(width_m1) + 1'b1);
    extra_pixels <= 16'(edges[3:2]) * (16'(width_m1) + 1'b1);
    skip_rows    <= GLB_GROW_W'(skip_pixels * stream_cfg.glb_stride3);
    skip_bytes   <= AXI_ADDR_W'($signed({1'b0, skip_pixels}) * stream_cfg.stride3);
  end

  // SEQUENCE
  always_comb begin
    job_cfg = stream_cfg;
    if (job.save) begin
      job_cfg = save_cfg;
      job_cfg.dram_base = job.save_dram;
      job_cfg.glb_base = job.save_row;
    end else if (rows_on) begin
      if (job.tile[1] == '0) begin
        job_cfg.count3 = job_cfg.count3 - skip_pixels;
        job_cfg.glb_base = job_cfg.glb_base + skip_rows;
        job_cfg.dram_base = job_cfg.dram_base + skip_bytes;
      end
      if (job.tile[1] == row_last) job_cfg.count3 = job_cfg.count3 + extra_pixels;
    end
  end
  assign both_ready  = walk_ready && read_ready;
  assign setup_start = state == STORE_IDLE && !job_empty && job_cfg.enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STORE_IDLE;
    end else begin
      case (state)
        STORE_IDLE: begin
          if (setup_start) state <= STORE_WAIT;
          else if (!job_empty) state <= STORE_END;
        end
        STORE_WAIT: if (setup_done) state <= STORE_PUSH;
        STORE_PUSH: if (both_ready) state <= STORE_END;
        STORE_END: begin
          if (job_cfg.enable ? walk_ready : both_ready) state <= STORE_IDLE;
        end
        default: state <= STORE_IDLE;
      endcase
    end
  end

  assign job_pop = state == STORE_END && (job_cfg.enable ? walk_ready : both_ready);

  cn_dma_stream_setup u_setup (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (setup_start),
      .cfg       (job_cfg),
      .tile      (job.tile),
      .half      (job.half),
      .pad_enable(1'b0),
      .job       ('0),
      .ctx       (job.ctx),
      .done      (setup_done),
      .walk      (setup_walk)
  );

  // DESCRIPTORS
  // A disabled store stream still ends its job: the walker gets the end marker and the reader an empty job.
  always_comb begin
    walk = setup_walk;
    read_walk = setup_walk;
    walk_valid = 1'b0;
    read_valid = 1'b0;
    if (state == STORE_PUSH) begin
      walk_valid = both_ready;
      read_valid = both_ready;
    end else if (state == STORE_END) begin
      walk = '0;
      walk.last = 1'b1;
      walk.ctx = job.ctx;
      read_walk = walk;
      walk_valid = job_cfg.enable ? walk_ready : both_ready;
      read_valid = !job_cfg.enable && both_ready;
    end
  end

endmodule
