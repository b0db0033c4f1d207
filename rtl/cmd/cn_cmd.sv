// Command processor: ring scheduling, layer fetch and decode, and the tile loop.
module cn_cmd
  import cn_pkg::*;
#(
    parameter int unsigned NODES      = 8,
    parameter int unsigned MESH_ROWS  = 2,
    parameter int unsigned MESH_COLS  = 4,
    parameter int unsigned IACT_DEPTH = IACT_RF_DEPTH,
    parameter int unsigned WGT_DEPTH  = WGT_RF_DEPTH
) (
    input logic            clk,
    input logic            rst_n,
          cn_csr_if.cmd    csr,
          cn_fetch_if.cmd  fetch,
          cn_load_if.cmd   load,
          cn_store_if.cmd  store,
          cn_cfg_if.master cfg,
          cn_tile_if.cmd   tile [NODES]
);

  // ==========================================================================
  // SCHEDULER
  // ==========================================================================
  logic                  serve;
  logic                  pick_ready;
  logic                  pick_valid;
  logic [ RING_ID_W-1:0] pick_ring;
  logic [RING_IDX_W-1:0] pick_index;
  logic [ NUM_RINGS-1:0] work;
  logic                  exec_valid;
  logic [ RING_ID_W-1:0] exec_ring;
  logic                  complete;
  logic                  complete_fault;
  logic                  complete_wait;
  logic                  complete_preempt;
  logic [ NUM_RINGS-1:0] settling;
  logic                  settle_valid;
  logic [ RING_ID_W-1:0] settle_ring;
  logic                  settle_fault;
  logic                  preempt_request;
  logic [           3:0] wait_index;
  logic [           7:0] wait_count;

  assign serve = csr.enable && !csr.halt && csr.glb_ready;

  cn_cmd_sched u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_head       (csr.ring_head),
      .ring_size_log2  (csr.ring_size_log2),
      .ring_clear      (csr.ring_clear),
      .serve           (serve),
      .pick_ready      (pick_ready),
      .pick_valid      (pick_valid),
      .pick_ring       (pick_ring),
      .pick_index      (pick_index),
      .work            (work),
      .exec_valid      (exec_valid),
      .exec_ring       (exec_ring),
      .complete        (complete),
      .complete_fault  (complete_fault),
      .complete_wait   (complete_wait),
      .complete_preempt(complete_preempt),
      .settling        (settling),
      .settle_valid    (settle_valid),
      .settle_ring     (settle_ring),
      .settle_fault    (settle_fault),
      .wait_index      (wait_index),
      .wait_count      (wait_count),
      .sem_count       (csr.sem_count),
      .sem_faulted     (csr.sem_faulted),
      .ring_tail       (csr.ring_tail),
      .ring_state      (csr.ring_state)
  );

  // ==========================================================================
  // FRONT END
  // ==========================================================================
  logic                                  front_idle;
  logic                                  shadow_release;
  logic                                  entry_ready;
  logic                                  entry_accept;
  logic           [  RING_ID_W-1:0]      entry_ring;
  logic                                  entry_irq;
  logic                                  entry_layer;
  cn_entry_type_e                        entry_type;
  logic           [           15:0]      entry_sem;
  logic                                  entry_fault;
  cn_fault_e                             entry_fault_code;
  logic           [ AXI_ADDR_W-1:0]      entry_desc_addr;
  logic           [ AXI_ADDR_W-1:0]      entry_fault_addr;
  logic           [  MAX_NODES-1:0]      entry_node_mask;
  logic           [TILE_LEVELS-1:0]      entry_reduce_mask;
  logic           [TILE_LEVELS-1:0][7:0] entry_tile_count_m1;
  logic                                  entry_static_load;
  logic                                  entry_tile_load;
  logic                                  entry_plain_load;
  logic                                  entry_plain_output;
  logic                                  entry_store;
  logic           [ RING_IDX_W-1:0]      entry_index;
  logic                                  entry_psum_writer;
  logic           [  GLB_ROW_W-1:0]      entry_psum_base;
  logic           [    GLB_ROW_W:0]      entry_psum_words;
  logic                                  entry_pool_rows;

  cn_cmd_front #(
      .NODES     (NODES),
      .MESH_ROWS (MESH_ROWS),
      .MESH_COLS (MESH_COLS),
      .IACT_DEPTH(IACT_DEPTH),
      .WGT_DEPTH (WGT_DEPTH)
  ) u_front (
      .clk                (clk),
      .rst_n              (rst_n),
      .serve              (csr.enable && !csr.halt),
      .ring_base          (csr.ring_base),
      .ring_state         (csr.ring_state),
      .ring_tail          (csr.ring_tail),
      .work               (work),
      .pick_ready         (pick_ready),
      .pick_valid         (pick_valid),
      .pick_ring          (pick_ring),
      .pick_index         (pick_index),
      .fetch              (fetch),
      .cfg_valid          (cfg.valid),
      .cfg_addr           (cfg.addr),
      .cfg_data           (cfg.data),
      .shadow_release     (shadow_release),
      .ready              (entry_ready),
      .accept             (entry_accept),
      .entry_ring         (entry_ring),
      .entry_irq          (entry_irq),
      .entry_layer        (entry_layer),
      .entry_type_q       (entry_type),
      .entry_sem          (entry_sem),
      .entry_fault        (entry_fault),
      .entry_fault_code   (entry_fault_code),
      .entry_desc_addr    (entry_desc_addr),
      .entry_fault_addr   (entry_fault_addr),
      .entry_node_mask    (entry_node_mask),
      .entry_reduce_mask  (entry_reduce_mask),
      .entry_tile_count_m1(entry_tile_count_m1),
      .entry_static_load  (entry_static_load),
      .entry_tile_load    (entry_tile_load),
      .entry_plain_load   (entry_plain_load),
      .entry_plain_output (entry_plain_output),
      .entry_store        (entry_store),
      .entry_ring_index   (entry_index),
      .entry_psum_writer  (entry_psum_writer),
      .entry_psum_base    (entry_psum_base),
      .entry_psum_words   (entry_psum_words),
      .entry_pool_rows    (entry_pool_rows),
      .idle               (front_idle)
  );

  // ==========================================================================
  // NODE CONTROL
  // ==========================================================================
  logic                      tile_start;
  logic                      tile_half;
  logic                      tile_first;
  logic                      tile_last;
  logic      [          7:0] tile_rank;
  logic      [MAX_NODES-1:0] tile_abort;
  logic      [MAX_NODES-1:0] tile_done;
  logic      [MAX_NODES-1:0] tile_fault;
  cn_fault_e [MAX_NODES-1:0] tile_fault_code;
  logic      [MAX_NODES-1:0] tile_empty;
  logic      [MAX_NODES-1:0] node_mask;
  logic      [MAX_NODES-1:0] cluster_busy;

  for (genvar n = 0; n < MAX_NODES; n++) begin : g_node
    if (n < NODES) begin : g_present
      assign tile[n].start          = tile_start && node_mask[n];
      assign tile[n].half           = tile_half;
      assign tile[n].first          = tile_first;
      assign tile[n].last           = tile_last;
      assign tile[n].rank           = tile_rank;
      assign tile[n].abort          = tile_abort[n];
      assign tile[n].watchdog_limit = csr.watchdog_limit;
      assign tile_done[n]           = tile[n].done;
      assign tile_fault[n]          = tile[n].fault;
      assign tile_fault_code[n]     = tile[n].fault_code;
      assign tile_empty[n]          = tile[n].empty;
    end else begin : g_absent
      assign tile_done[n]       = 1'b0;
      assign tile_fault[n]      = 1'b0;
      assign tile_fault_code[n] = FAULT_NONE;
      assign tile_empty[n]      = 1'b1;
    end
  end

  // ==========================================================================
  // LAYER SEQUENCER
  // ==========================================================================
  // A ring above the running one with work asks the running layer to give way.
  always_comb begin
    preempt_request = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (RING_ID_W'(r) < exec_ring && work[r]) preempt_request = exec_valid && serve;
    end

  end

  logic                             layer_idle;
  logic                             commit_compute;
  logic                             take;
  logic                             load_begin;
  logic      [TILE_LEVELS-1:0][7:0] resume_tile;
  logic                             resume_half;
  logic                             resume_replay;
  logic                             replay_pending;
  logic                             idle_state;
  logic                             commit_state;
  logic                             run_state;
  logic                             yield_state;
  logic                             flush_state;
  logic                             faulted;
  logic                             new_fault;
  cn_fault_e                        new_fault_code;
  logic      [ AXI_ADDR_W-1:0]      new_fault_addr;
  logic                             nodes_flushed;
  logic      [TILE_LEVELS-1:0][7:0] compute_index;
  logic                             compute_half;
  logic                             compute_at_start;
  logic                             computes_started_all;
  logic                             tile_running;
  logic                             early;
  logic                             early_issue;
  logic                             early_issue_tiles;
  logic                             restore_offer;
  logic                             restoring;
  logic                             restore_taken;
  logic                             restore_done;
  logic                             unread_none;
  logic                             unread_one;
  logic                             store_error;
  logic                             store_push;
  logic      [TILE_LEVELS-1:0][7:0] run_index;

  cn_cmd_layer #(
      .NODES(NODES)
  ) u_layer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .entry_ready         (entry_ready),
      .entry_accept        (entry_accept),
      .entry_ring          (entry_ring),
      .entry_irq           (entry_irq),
      .entry_layer         (entry_layer),
      .entry_type          (entry_type),
      .entry_sem           (entry_sem),
      .entry_fault         (entry_fault),
      .entry_fault_code    (entry_fault_code),
      .entry_desc_addr     (entry_desc_addr),
      .entry_fault_addr    (entry_fault_addr),
      .entry_node_mask     (entry_node_mask),
      .entry_index         (entry_index),
      .entry_psum_writer   (entry_psum_writer),
      .entry_psum_base     (entry_psum_base),
      .entry_psum_words    (entry_psum_words),
      .entry_pool_rows     (entry_pool_rows),
      .ring_save           (csr.ring_save),
      .preempt_request     (preempt_request),
      .exec_valid          (exec_valid),
      .exec_ring           (exec_ring),
      .complete            (complete),
      .complete_fault      (complete_fault),
      .complete_wait       (complete_wait),
      .complete_preempt    (complete_preempt),
      .settling            (settling),
      .settle_valid        (settle_valid),
      .settle_ring         (settle_ring),
      .settle_fault        (settle_fault),
      .wait_index          (wait_index),
      .wait_count          (wait_count),
      .shadow_release      (shadow_release),
      .commit_load         (cfg.commit_load),
      .commit_compute      (commit_compute),
      .commit_store        (cfg.commit_store),
      .sem_faulted         (csr.sem_faulted),
      .sem_signal_valid    (csr.sem_signal_valid),
      .sem_signal_dest     (csr.sem_signal_dest),
      .sem_signal_index    (csr.sem_signal_index),
      .sem_signal_ready    (csr.sem_signal_ready),
      .sem_take_valid      (csr.sem_take_valid),
      .sem_take_index      (csr.sem_take_index),
      .sem_take_count      (csr.sem_take_count),
      .sem_take_done       (csr.sem_take_done),
      .take                (take),
      .load_begin          (load_begin),
      .resume_tile         (resume_tile),
      .resume_half         (resume_half),
      .resume_replay       (resume_replay),
      .replay_pending      (replay_pending),
      .idle_state          (idle_state),
      .commit_state        (commit_state),
      .run_state           (run_state),
      .yield_state         (yield_state),
      .flush_state         (flush_state),
      .faulted             (faulted),
      .new_fault           (new_fault),
      .new_fault_code      (new_fault_code),
      .new_fault_addr      (new_fault_addr),
      .nodes_flushed       (nodes_flushed),
      .compute_index       (compute_index),
      .compute_half        (compute_half),
      .compute_at_start    (compute_at_start),
      .computes_started_all(computes_started_all),
      .tile_running        (tile_running),
      .early               (early),
      .early_issue         (early_issue),
      .early_issue_tiles   (early_issue_tiles),
      .restore_offer       (restore_offer),
      .restoring           (restoring),
      .restore_taken       (restore_taken),
      .restore_done        (restore_done),
      .unread_none         (unread_none),
      .unread_one          (unread_one),
      .store_error         (store_error),
      .store_push          (store_push),
      .run_index           (run_index),
      .tile_half           (tile_half),
      .load_job_valid      (load.job_valid),
      .load_idle           (load.idle),
      .load_discard        (load.discard),
      .load_discard_ctx    (load.discard_ctx),
      .load_restore_cfg    (load.restore_cfg),
      .load_write_hold     (load.write_hold),
      .store               (store),
      .tile_abort          (tile_abort),
      .tile_empty          (tile_empty),
      .node_mask           (node_mask),
      .fault_valid         (csr.fault_valid),
      .fault_code          (csr.fault_code),
      .fault_ring          (csr.fault_ring),
      .fault_desc          (csr.fault_desc),
      .fault_addr          (csr.fault_addr),
      .ring_done           (csr.ring_done),
      .layer_done          (csr.layer_done),
      .idle                (layer_idle),
      .ctx_valid           (csr.ctx_valid),
      .ctx_saved           (csr.ctx_saved),
      .ctx_desc            (csr.ctx_desc),
      .ctx_tile            (csr.ctx_tile),
      .ctx_index           (csr.ctx_index)
  );

  // ==========================================================================
  // TILE LOOP
  // ==========================================================================
  cn_cmd_tiles #(
      .NODES(NODES)
  ) u_tiles (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tile_limit          (csr.tile_limit),
      .watchdog_limit      (csr.watchdog_limit),
      .preempt_request     (preempt_request),
      .entry_ring          (entry_ring),
      .entry_layer         (entry_layer),
      .entry_fault         (entry_fault),
      .entry_reduce_mask   (entry_reduce_mask),
      .entry_tile_count_m1 (entry_tile_count_m1),
      .entry_static_load   (entry_static_load),
      .entry_tile_load     (entry_tile_load),
      .entry_plain_load    (entry_plain_load),
      .entry_plain_output  (entry_plain_output),
      .entry_store         (entry_store),
      .take                (take),
      .load_begin          (load_begin),
      .resume_tile         (resume_tile),
      .resume_half         (resume_half),
      .resume_replay       (resume_replay),
      .replay_pending      (replay_pending),
      .ring                (exec_ring),
      .node_mask           (node_mask),
      .idle_state          (idle_state),
      .commit_state        (commit_state),
      .run_state           (run_state),
      .yield_state         (yield_state),
      .flush_state         (flush_state),
      .faulted             (faulted),
      .new_fault           (new_fault),
      .new_fault_code      (new_fault_code),
      .new_fault_addr      (new_fault_addr),
      .nodes_flushed       (nodes_flushed),
      .compute_index       (compute_index),
      .compute_half        (compute_half),
      .compute_at_start    (compute_at_start),
      .computes_started_all(computes_started_all),
      .tile_running        (tile_running),
      .early               (early),
      .early_issue         (early_issue),
      .early_issue_tiles   (early_issue_tiles),
      .restore_offer       (restore_offer),
      .restoring           (restoring),
      .restore_taken       (restore_taken),
      .restore_done        (restore_done),
      .unread_none         (unread_none),
      .unread_one          (unread_one),
      .store_error         (store_error),
      .store_error_code    (store.error_code),
      .store_error_addr    (store.error_addr),
      .store_push          (store_push),
      .run_index           (run_index),
      .load_job_valid      (load.job_valid),
      .load_job_ready      (load.job_ready),
      .load_job_prologue   (load.job_prologue),
      .load_job_tile       (load.job_tile),
      .load_job_half       (load.job_half),
      .load_job_ctx        (load.job_ctx),
      .load_job_restore    (load.job_restore),
      .load_done           (load.done),
      .load_done_error     (load.done_error),
      .load_done_ctx       (load.done_ctx),
      .load_error          (load.error),
      .load_error_ctx      (load.error_ctx),
      .load_error_addr     (load.error_addr),
      .tile_start          (tile_start),
      .tile_half           (tile_half),
      .tile_first          (tile_first),
      .tile_last           (tile_last),
      .tile_rank           (tile_rank),
      .tile_done           (tile_done),
      .tile_fault          (tile_fault),
      .tile_fault_code     (tile_fault_code),
      .tile_done_pulse     (csr.tile_done),
      .tile_overrun        (csr.tile_overrun),
      .cluster_busy        (cluster_busy),
      .stall_load          (csr.stall_load),
      .stall_store         (csr.stall_store)
  );

  assign cfg.commit_compute = commit_compute;
  assign csr.commit         = commit_compute;
  assign csr.commit_ring    = exec_ring;
  assign csr.cluster_busy   = cluster_busy;

  // ==========================================================================
  // IDLE
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n) csr.idle <= 1'b1;
    else csr.idle <= front_idle && layer_idle && !pick_valid && load.idle && store.idle;
  end

endmodule
