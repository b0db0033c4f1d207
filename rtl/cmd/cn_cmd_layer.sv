// Layer sequencer: configuration commit, the three-pointer tile loop and fault flush.
module cn_cmd_layer
  import cn_pkg::*;
#(
    parameter int unsigned NODES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [31:0] tile_limit,
    input logic [31:0] watchdog_limit,
    // entry from the front end
    input logic entry_ready,
    output logic entry_accept,
    input logic [RING_ID_W-1:0] entry_ring,
    input logic entry_irq,
    input logic entry_layer,
    input cn_entry_type_e entry_type,
    // bits [3:2] of entry word 3 are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] entry_sem,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic entry_fault,
    input cn_fault_e entry_fault_code,
    input logic [AXI_ADDR_W-1:0] entry_desc_addr,
    input logic [AXI_ADDR_W-1:0] entry_fault_addr,
    input logic [MAX_NODES-1:0] entry_node_mask,
    input logic [TILE_LEVELS-1:0] entry_reduce_mask,
    input logic [TILE_LEVELS-1:0][7:0] entry_tile_count_m1,
    input logic entry_static_load,
    input logic entry_tile_load,
    input logic entry_plain_load,
    input logic entry_store,
    input logic [RING_IDX_W-1:0] entry_index,
    input logic entry_psum_writer,
    input logic [GLB_ROW_W-1:0] entry_psum_base,
    input logic [GLB_ROW_W:0] entry_psum_words,
    input logic entry_pool_rows,
    input logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_save,
    input logic preempt_request,  // a higher ring has work
    // ring scheduler
    output logic exec_valid,
    output logic [RING_ID_W-1:0] exec_ring,
    output logic complete,
    output logic complete_fault,
    output logic complete_wait,  // WAIT blocked, TAIL stays
    output logic complete_preempt,  // layer gave way, TAIL stays
    output logic [NUM_RINGS-1:0] settling,  // gave way, writes still without B response
    output logic settle_valid,  // pulse, the writes of settle_ring are all acknowledged
    output logic [RING_ID_W-1:0] settle_ring,
    output logic settle_fault,  // one of them failed, the ring faults
    output logic [3:0] wait_index,
    output logic [7:0] wait_count,
    output logic shadow_release,
    // configuration commit
    output logic commit_load,
    output logic commit_compute,
    output logic commit_store,
    // semaphores
    input logic [NUM_SEMS-1:0] sem_faulted,
    output logic sem_signal_valid,
    output logic [1:0] sem_signal_dest,
    output logic [3:0] sem_signal_index,
    input logic sem_signal_ready,
    output logic sem_take_valid,
    output logic [3:0] sem_take_index,
    output logic [7:0] sem_take_count,
    input logic sem_take_done,
    // DMA engines
    cn_load_if.cmd load,
    cn_store_if.cmd store,
    // nodes
    output logic tile_start,
    output logic tile_half,
    output logic tile_first,
    output logic tile_last,
    output logic [7:0] tile_rank,
    output logic [MAX_NODES-1:0] tile_abort,
    input logic [MAX_NODES-1:0] tile_done,
    input logic [MAX_NODES-1:0] tile_fault,
    input cn_fault_e [MAX_NODES-1:0] tile_fault_code,
    input logic [MAX_NODES-1:0] tile_empty,
    output logic [MAX_NODES-1:0] node_mask,
    // status
    output logic fault_valid,
    output cn_fault_e fault_code,
    output logic [RING_ID_W-1:0] fault_ring,
    output logic [AXI_ADDR_W-1:0] fault_desc,
    output logic [AXI_ADDR_W-1:0] fault_addr,
    output logic [NUM_RINGS-1:0] ring_done,
    output logic layer_done,
    output logic tile_done_pulse,
    output logic tile_overrun,
    output logic [MAX_NODES-1:0] cluster_busy,
    output logic stall_load,  // the next tile waits for its load only
    output logic stall_store,  // the next tile waits for a store to read the GLB
    output logic idle,
    // context records
    output logic [NUM_RINGS-1:0] ctx_valid,
    output logic [NUM_RINGS-1:0] ctx_saved,
    output logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] ctx_desc,
    output logic [NUM_RINGS-1:0][TILE_LEVELS-1:0][7:0] ctx_tile,
    output logic [NUM_RINGS-1:0][RING_IDX_W-1:0] ctx_index
);

  typedef enum logic [2:0] {
    B_IDLE,
    B_COMMIT,
    B_RUN,
    B_FLUSH,
    B_DRAIN,
    B_SYNC,
    B_YIELD,
    B_END
  } layer_state_e;

  typedef logic [TILE_LEVELS-1:0][7:0] tile_index_t;

  localparam logic [MAX_NODES-1:0] NODE_PRESENT = MAX_NODES'((1 << NODES) - 1);
  localparam int unsigned FLUSH_GUARD = 16;  // longer than the network flush window

  layer_state_e                     state;
  logic           [  RING_ID_W-1:0] ring;
  logic                             irq_flag;
  logic                             is_layer;
  logic           [TILE_LEVELS-1:0] reduce_mask;
  tile_index_t                      count_m1;
  logic                             has_static;
  logic                             has_tile_load;
  logic                             has_store;
  logic           [ AXI_ADDR_W-1:0] desc_addr;
  cn_entry_type_e                   kind;
  logic           [            1:0] sem_dest;
  logic           [            3:0] sem_index;
  logic           [            7:0] sem_count;
  logic                             sync_ready;  // earlier writes of the ring acknowledged
  logic                             parked;
  logic           [ RING_IDX_W-1:0] entry_position;  // ring entry index of the layer
  logic                             psum_writer;
  logic           [  GLB_ROW_W-1:0] psum_base;
  logic           [    GLB_ROW_W:0] psum_words;
  logic                             resumed;  // started from the record of its ring
  logic                             save_skip;  // the save area already holds this context
  tile_index_t                      start_index;  // first tile, nonzero on a resume
  logic                             start_half;
  logic                             preempt_now;
  logic                             tile_aborted;
  logic           [  NUM_RINGS-1:0] ctx_half;
  logic                             replay;  // the first tile of the resume is the previous row tile again
  logic                             replay_run;  // the running tile is that one, its store is left out
  logic                             entry_replay;
  tile_index_t                      replay_index;
  tile_index_t                      record_index;

  logic                             faulted;
  cn_fault_e                        fault_code_q;
  logic           [ AXI_ADDR_W-1:0] fault_addr_q;
  logic                             new_fault;
  cn_fault_e                        new_fault_code;
  logic           [ AXI_ADDR_W-1:0] new_fault_addr;
  logic           [ AXI_ADDR_W-1:0] load_error_addr;
  logic                             load_error_seen;

  logic                             committed_load;
  logic                             committed_compute;
  logic                             committed_store;
  logic                             released;  // shadow handed back to the front end
  logic                             yielded;  // the layer gave way to a higher ring
  logic                             store_commit_open;
  logic                             nodes_empty;
  logic                             early;  // the load pointer belongs to the next entry
  logic                             early_start;
  logic                             early_issue;
  logic                             early_issue_tiles;
  logic                             early_discard;
  logic                             early_taken;
  logic                             early_busy;
  logic           [  RING_ID_W-1:0] early_ring;

  assign exec_valid   = state != B_IDLE || complete;
  assign exec_ring    = ring;
  assign entry_accept = state == B_IDLE && entry_ready && !complete && !early_busy;
  assign nodes_empty  = &(tile_empty | ~NODE_PRESENT);
  assign store_commit_open = is_layer && !(state inside {B_IDLE, B_SYNC, B_END});

  // ==========================================================================
  // TILE INDEX COUNTERS
  // ==========================================================================
  function automatic tile_index_t next_index(input tile_index_t index, input tile_index_t last);
    tile_index_t next;
    logic carry;
    next  = index;
    carry = 1'b1;
    for (int l = 0; l < TILE_LEVELS; l++) begin
      if (carry) begin
        if (index[l] == last[l]) begin
          next[l] = '0;
        end else begin
          next[l] = index[l] + 1'b1;
          carry   = 1'b0;
        end
      end
    end
    return next;
  endfunction

  function automatic logic is_final(input tile_index_t index, input tile_index_t last);
    return index == last;
  endfunction

  // save and restore jobs
  logic                 move_start;
  logic                 move_clear;
  logic                 move_restore;  // the jobs are a restore, else a save
  logic                 move_offer;
  logic                 move_finished;
  logic                 move_pending;
  logic                 restore_done;
  logic                 save_offer;
  logic                 save_fire;
  logic                 save_started;
  cn_stream_cfg_t       move_cfg;

  // ==========================================================================
  // LOAD POINTER
  // ==========================================================================
  // The pointer has its own copy of the layer fields, because the next layer
  // can take it over while the layer that gave way is still ending.
  logic           [RING_ID_W-1:0] load_ring;
  logic                           load_static;
  logic                           load_tile;
  logic                           load_plain;
  tile_index_t                    load_count_m1;
  logic                           load_begin;
  logic                           entry_resume;  // the entry matches the record of its ring
  tile_index_t          load_index;
  logic                 load_half;
  logic                 loads_issued_all;
  logic                 prologue_issued;
  logic                 prologue_done;
  logic           [1:0] load_lead;  // tile loads issued whose compute has not ended
  logic           [1:0] loads_ready;  // tile loads done whose compute has not started
  logic                 load_issue;
  logic                 load_fire;
  logic                 load_done_here;
  logic                 compute_start;
  logic                 compute_end;
  logic                 restore_issue;
  logic                 restoring;  // restore jobs left or in flight
  logic                 running;  // in B_RUN with no fault
  logic                 load_open;  // a job may go to the load port after the prologue

  assign load_fire = load.job_valid && load.job_ready;
  assign load_done_here = load.done && load.done_ctx == load_ring && (state != B_IDLE || early);
  assign running = state == B_RUN && !faulted && !new_fault;
  assign load_open = (running || early_issue) && !load.job_valid && (!load_static || prologue_issued);
  assign load_issue = load_open && (running ? !restoring : early_issue_tiles) && load_tile && !loads_issued_all &&
      load_lead != (load_plain ? 2'd1 : 2'd2);
  assign restore_issue = load_open && running && move_restore && move_offer;
  assign entry_resume = ctx_valid[entry_ring] && ctx_index[entry_ring] == entry_index &&
      ctx_desc[entry_ring] == entry_desc_addr;
  assign load_begin = early_start || (entry_accept && !early_taken);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_ring     <= '0;
      load_static   <= 1'b0;
      load_tile     <= 1'b0;
      load_plain    <= 1'b0;
      load_count_m1 <= '0;
    end else if (load_begin) begin
      load_ring     <= entry_ring;
      load_static   <= entry_static_load && entry_layer && !entry_fault;
      load_tile     <= entry_tile_load && entry_layer && !entry_fault;
      load_plain    <= entry_plain_load;
      load_count_m1 <= entry_tile_count_m1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load.job_valid    <= 1'b0;
      load.job_prologue <= 1'b0;
      load.job_tile     <= '0;
      load.job_half     <= 1'b0;
      load.job_ctx      <= '0;
      load.job_restore  <= 1'b0;
      load_index        <= '0;
      load_half         <= 1'b0;
      loads_issued_all  <= 1'b0;
      prologue_issued   <= 1'b0;
    end else begin
      if (load_fire) load.job_valid <= 1'b0;

      if (load_begin) begin
        load_index       <= entry_replay ? replay_index : entry_resume ? ctx_tile[entry_ring] : '0;
        load_half        <= entry_resume && (ctx_half[entry_ring] ^ entry_replay);
        loads_issued_all <= 1'b0;
        prologue_issued  <= 1'b0;
      end else if ((running || early_issue) && !load.job_valid && load_static && !prologue_issued) begin
        load.job_valid    <= 1'b1;
        load.job_prologue <= 1'b1;
        load.job_tile     <= '0;
        load.job_half     <= 1'b0;
        load.job_ctx      <= load_ring;
        load.job_restore  <= 1'b0;
        prologue_issued   <= 1'b1;
      end else if (restore_issue) begin
        load.job_valid    <= 1'b1;
        load.job_prologue <= 1'b0;
        load.job_tile     <= '0;
        load.job_half     <= 1'b0;
        load.job_ctx      <= load_ring;
        load.job_restore  <= 1'b1;
      end else if (load_issue) begin
        load.job_valid    <= 1'b1;
        load.job_prologue <= 1'b0;
        load.job_restore  <= 1'b0;
        load.job_tile     <= load_index;
        load.job_half     <= load_half;
        load.job_ctx      <= load_ring;
        load_index        <= next_index(load_index, load_count_m1);
        load_half         <= !load_half;
        loads_issued_all  <= is_final(load_index, load_count_m1);
      end
    end
  end

  // job accounting; the load engine finishes its jobs in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prologue_done <= 1'b0;
      load_lead     <= '0;
      loads_ready   <= '0;
    end else if (load_begin) begin
      prologue_done <= 1'b0;
      load_lead     <= '0;
      loads_ready   <= '0;
    end else begin
      // the tile that ends during an early load is the old context's
      load_lead <= load_lead + 2'(load_issue) - 2'(compute_end && has_tile_load && !early);
      if ((load_done_here && load_static && !prologue_done) || restore_done) begin
        prologue_done <= prologue_done || !restore_done;
        loads_ready   <= loads_ready - 2'(compute_start && has_tile_load);
      end else begin
        loads_ready <= loads_ready + 2'(load_done_here) - 2'(compute_start && has_tile_load);
      end
    end
  end

  // store pointer
  logic store_push;
  logic store_queue_empty;
  logic unread_none;
  logic unread_one;
  logic ring_acked;
  logic ack_own;
  logic late_fault;  // a write of a context that gave way failed
  logic [RING_ID_W-1:0] late_ring;
  cn_fault_e late_code;
  logic [AXI_ADDR_W-1:0] late_addr;

  // ==========================================================================
  // COMPUTE POINTER
  // ==========================================================================
  tile_index_t                 compute_index;
  tile_index_t                 run_index;
  logic                        compute_half;
  logic                        computes_started_all;
  logic                        tile_running;
  logic                        previous_last;  // the tile before the next one stores
  logic        [MAX_NODES-1:0] busy;
  logic        [MAX_NODES-1:0] busy_next;
  logic                        abort_issue;
  logic                        inputs_ready;
  logic                        store_clear;
  logic                        compute_blocked_by_load;
  logic        [         31:0] tile_cycles;
  logic                        tile_over;
  logic        [         31:0] wait_cycles;
  logic                        input_timeout;
  logic                        tile_first_next;
  logic                        tile_last_next;
  logic        [          7:0] tile_rank_next;

  assign inputs_ready = (!has_static || prologue_done) && !restoring && (!has_tile_load || loads_ready != '0);
  assign store_clear = previous_last ? unread_one : unread_none;
  assign compute_start = running && !tile_running && !computes_started_all && inputs_ready && store_clear;
  assign compute_blocked_by_load = state == B_RUN && !faulted && !tile_running && !computes_started_all &&
      store_clear && !inputs_ready;
  assign busy_next = abort_issue ? '0 : busy & ~tile_done;
  assign compute_end = tile_running && busy_next == '0 && state inside {B_RUN, B_YIELD};

  always_comb begin
    tile_first_next = 1'b1;
    tile_last_next  = 1'b1;
    for (int l = 0; l < TILE_LEVELS; l++) begin
      if (reduce_mask[l] && compute_index[l] != '0) tile_first_next = 1'b0;
      if (reduce_mask[l] && compute_index[l] != count_m1[l]) tile_last_next = 1'b0;
    end
  end

  assign tile_rank_next = compute_index[0] + 8'((count_m1[0] + 9'd1) * compute_index[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compute_index        <= '0;
      run_index            <= '0;
      compute_half         <= 1'b0;
      computes_started_all <= 1'b0;
      tile_running         <= 1'b0;
      previous_last        <= 1'b0;
      busy                 <= '0;
      tile_start           <= 1'b0;
      tile_half            <= 1'b0;
      tile_first           <= 1'b0;
      tile_last            <= 1'b0;
      tile_rank            <= '0;
      tile_done_pulse      <= 1'b0;
    end else begin
      tile_start      <= 1'b0;
      tile_done_pulse <= 1'b0;
      busy            <= busy_next;
      if (state == B_COMMIT) begin
        compute_index        <= start_index;
        compute_half         <= start_half;
        computes_started_all <= 1'b0;
        tile_running         <= 1'b0;
        previous_last        <= 1'b0;
      end else if (compute_start) begin
        tile_start           <= 1'b1;
        tile_half            <= compute_half;
        tile_first           <= tile_first_next;
        tile_last            <= tile_last_next;
        tile_rank            <= tile_rank_next;
        run_index            <= compute_index;
        busy                 <= node_mask;
        tile_running         <= 1'b1;
        compute_index        <= next_index(compute_index, count_m1);
        compute_half         <= !compute_half;
        computes_started_all <= is_final(compute_index, count_m1);
      end else if (compute_end) begin
        tile_running    <= 1'b0;
        tile_done_pulse <= 1'b1;
        previous_last   <= tile_last && has_store && !replay_run;
      end else if (tile_running && busy_next == '0) begin
        tile_running <= 1'b0;
      end
    end
  end

  assign store_push = compute_end && tile_last && has_store && !replay_run;
  assign cluster_busy = busy;
  assign stall_load = compute_blocked_by_load;
  assign stall_store     = state == B_RUN && !faulted && !tile_running && !computes_started_all && !store_clear;

  // tile length against the active limit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_cycles  <= '0;
      tile_over    <= 1'b0;
      tile_overrun <= 1'b0;
    end else begin
      tile_overrun <= compute_end && tile_over;
      if (compute_start) begin
        tile_cycles <= '0;
        tile_over   <= 1'b0;
      end else if (tile_running) begin
        if (tile_cycles != '1) tile_cycles <= tile_cycles + 1'b1;
        if (tile_limit != '0 && tile_cycles == tile_limit && busy_next != '0) tile_over <= 1'b1;
      end
    end
  end

  // input wait against the watchdog limit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_cycles   <= '0;
      input_timeout <= 1'b0;
    end else begin
      input_timeout <= 1'b0;
      if (!compute_blocked_by_load) begin
        wait_cycles <= '0;
      end else begin
        if (wait_cycles != '1) wait_cycles <= wait_cycles + 1'b1;
        if (watchdog_limit != '0 && wait_cycles == watchdog_limit) input_timeout <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // STORE POINTER
  // ==========================================================================
  cn_cmd_store u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .ring        (ring),
      .clear       (state == B_COMMIT),
      .push        (store_push),
      .push_tile   (run_index),
      .push_half   (tile_half),
      .committed   (committed_store),
      .save_offer  (save_offer),
      .save_cfg    (move_cfg),
      .own_active  (state inside {B_RUN, B_YIELD}),
      .yield_end   (state == B_END && yielded && !faulted),
      .record_busy (state == B_END),
      .store       (store),
      .save_fire   (save_fire),
      .queue_empty (store_queue_empty),
      .unread_none (unread_none),
      .unread_one  (unread_one),
      .ring_acked  (ring_acked),
      .ack_own     (ack_own),
      .settling    (settling),
      .settle_valid(settle_valid),
      .settle_ring (settle_ring),
      .settle_fault(settle_fault),
      .late_fault  (late_fault),
      .late_ring   (late_ring),
      .late_code   (late_code),
      .late_addr   (late_addr)
  );

  // ==========================================================================
  // FAULT DETECTION
  // ==========================================================================
  always_comb begin
    new_fault      = 1'b0;
    new_fault_code = FAULT_NONE;
    new_fault_addr = '0;
    if (load.error && load.error_ctx == ring) begin
      new_fault      = 1'b1;
      new_fault_code = state == B_YIELD ? FAULT_DISCARD_ERROR : FAULT_LOAD_ERROR;
      new_fault_addr = load.error_addr;
    end else if (load.done && load.done_ctx == ring && load.done_error && !early) begin
      new_fault      = 1'b1;
      new_fault_code = state == B_YIELD ? FAULT_DISCARD_ERROR : FAULT_LOAD_ERROR;
      new_fault_addr = load_error_seen ? load_error_addr : '0;
    end else if (load_error_seen && state == B_RUN) begin
      // a read of an early load failed before the layer was taken
      new_fault      = 1'b1;
      new_fault_code = FAULT_LOAD_ERROR;
      new_fault_addr = load_error_addr;
    end else if (store.ack_done && store.ack_error && ack_own) begin
      new_fault      = 1'b1;
      new_fault_code = store.error_code;
      new_fault_addr = store.error_addr;
    end else if (input_timeout) begin
      new_fault      = 1'b1;
      new_fault_code = FAULT_INPUT_TIMEOUT;
    end else if (tile_aborted) begin
      new_fault      = 1'b1;
      new_fault_code = FAULT_TILE_ABORTED;
    end else begin
      for (int n = MAX_NODES - 1; n >= 0; n--) begin
        if (tile_fault[n] && node_mask[n] && tile_running) begin
          new_fault      = 1'b1;
          new_fault_code = tile_fault_code[n];
        end
      end
    end
    if (!(state inside {B_RUN, B_YIELD})) new_fault = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_error_seen <= 1'b0;
      load_error_addr <= '0;
    end else if (load_begin) begin
      load_error_seen <= 1'b0;
    end else if (load.error && load.error_ctx == load_ring && !load_error_seen) begin
      load_error_seen <= 1'b1;
      load_error_addr <= load.error_addr;
    end
  end

  // ==========================================================================
  // SIGNAL, WAIT AND FENCE
  // ==========================================================================
  assign sync_ready       = ring_acked && store_queue_empty;
  assign sem_signal_valid = state == B_SYNC && kind == ENTRY_SIGNAL && sync_ready;
  assign sem_signal_dest  = sem_dest;
  assign sem_signal_index = sem_index;
  assign sem_take_valid   = state == B_SYNC && kind == ENTRY_WAIT && !sem_faulted[sem_index];
  assign sem_take_index   = sem_index;
  assign sem_take_count   = sem_count;
  assign wait_index       = sem_index;
  assign wait_count       = sem_count;

  // ==========================================================================
  // LAYER STATE MACHINE
  // ==========================================================================
  localparam int unsigned GUARD_W = $clog2(FLUSH_GUARD + 1);

  logic                 layer_complete;
  logic                 flush_clear;
  logic [MAX_NODES-1:0] flush_wait;  // nodes whose flush has not reported done
  logic [  GUARD_W-1:0] flush_guard;
  logic                 discard_sent;

  assign layer_complete = computes_started_all && !tile_running && store_queue_empty && ring_acked &&
      !load.job_valid && committed_store;
  assign flush_clear = flush_wait == '0 && flush_guard == '0 && load.idle && store.idle && store_queue_empty;

  // FLUSH OF EVERY NODE
  // A word of the layer can still pass through the router of a node outside
  // the mask, so the flush goes to every node. A done pulse already on its
  // way when the abort is sent is ignored for the first cycles.
  assign abort_issue = state == B_FLUSH && !load.job_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_wait  <= '0;
      flush_guard <= '0;
    end else if (abort_issue) begin
      flush_wait  <= NODE_PRESENT;
      flush_guard <= GUARD_W'(FLUSH_GUARD);
    end else begin
      if (flush_guard != '0) flush_guard <= flush_guard - 1'b1;
      if (flush_guard <= GUARD_W'(FLUSH_GUARD - 2)) flush_wait <= flush_wait & ~tile_done;
    end
  end

  // PSUM SAVE AND RESTORE
  // A resumed layer that was saved restores when it is taken. Its restore
  // jobs follow the prologue, and no tile load or tile starts before they
  // are done.
  logic restore_needed;
  logic save_needed;

  assign restore_needed = entry_layer && !entry_fault && entry_psum_writer && ctx_valid[entry_ring] &&
      ctx_saved[entry_ring] && ctx_index[entry_ring] == entry_index && ctx_desc[entry_ring] == entry_desc_addr;
  assign save_needed = psum_writer && !(resumed && ctx_saved[ring] && compute_index == start_index);
  assign move_start = (entry_accept && restore_needed) ||
      (running && !layer_complete && preempt_now && save_needed);
  assign move_clear = entry_accept && !restore_needed;
  assign restoring = move_restore && move_pending;
  assign restore_done = restoring && !early && load_done_here && !(load_static && !prologue_done);
  // Every tile store has read the GLB before the first save job, so each
  // read_done after it belongs to the save.
  assign save_offer = state == B_YIELD && !move_restore && move_offer && !faulted && !new_fault &&
      !tile_running && store_queue_empty && (unread_none || save_started);
  assign move_finished = move_restore ? restore_done : store.read_done && !move_restore && move_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) move_restore <= 1'b0;
    else if (move_start) move_restore <= state == B_IDLE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || move_start) save_started <= 1'b0;
    else if (save_fire) save_started <= 1'b1;
  end

  cn_cmd_save u_save (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (move_start),
      .clear    (move_clear),
      .node_mask(state == B_IDLE ? entry_node_mask & NODE_PRESENT : node_mask),
      .area     (state == B_IDLE ? ring_save[entry_ring] : ring_save[ring]),
      .base     (state == B_IDLE ? entry_psum_base : psum_base),
      .words    (state == B_IDLE ? entry_psum_words : psum_words),
      .offer    (move_offer),
      .issued   ((load_fire && load.job_restore) || save_fire),
      .finished (move_finished),
      .job_cfg  (move_cfg),
      .pending  (move_pending)
  );

  assign load.restore_cfg = move_cfg;

  // PREEMPTION
  assign preempt_now = preempt_request && !computes_started_all;
  // A request that arrives after the tile passed the limit aborts it at once.
  assign tile_aborted = preempt_request && tile_running && busy_next != '0 &&
      (tile_over || (tile_limit != '0 && tile_cycles == tile_limit));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_valid <= '0;
      ctx_saved <= '0;
      ctx_desc  <= '0;
      ctx_tile  <= '0;
      ctx_half  <= '0;
      ctx_index <= '0;
    end else if (state == B_END && !(yielded && !faulted && save_skip)) begin
      ctx_valid[ring] <= yielded && !faulted;
      ctx_saved[ring] <= yielded && !faulted && psum_writer;
      if (yielded && !faulted) begin
        ctx_desc[ring]  <= desc_addr;
        ctx_tile[ring]  <= record_index;
        ctx_half[ring]  <= compute_half ^ replay;
        ctx_index[ring] <= entry_position;
      end
    end else if (late_fault) begin
      ctx_valid[late_ring] <= 1'b0;
      ctx_saved[late_ring] <= 1'b0;
    end
  end

  // RECOMPUTED ROW TILE
  // A layer that pools across row tiles resumes at row tile t > 0 by running
  // tile t - 1 again without its store, which rebuilds the block that the
  // pooling pass of tile t reads in the other half. The record keeps t.
  assign entry_replay = entry_resume && entry_pool_rows && entry_layer && !entry_fault &&
      ctx_tile[entry_ring][1] != '0;

  always_comb begin
    replay_index    = ctx_tile[entry_ring];
    replay_index[1] = ctx_tile[entry_ring][1] - 1'b1;
    record_index    = compute_index;
    if (replay) record_index[1] = compute_index[1] + 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay     <= 1'b0;
      replay_run <= 1'b0;
    end else if (state == B_IDLE && entry_ready && !complete) begin
      replay     <= entry_replay;
      replay_run <= 1'b0;
    end else if (compute_start) begin
      replay     <= 1'b0;
      replay_run <= replay;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= B_IDLE;
      ring              <= '0;
      irq_flag          <= 1'b0;
      is_layer          <= 1'b0;
      node_mask         <= '0;
      reduce_mask       <= '0;
      count_m1          <= '0;
      has_static        <= 1'b0;
      has_tile_load     <= 1'b0;
      has_store         <= 1'b0;
      desc_addr         <= '0;
      kind              <= ENTRY_NOP;
      sem_dest          <= '0;
      sem_index         <= '0;
      sem_count         <= '0;
      parked            <= 1'b0;
      entry_position    <= '0;
      psum_writer       <= 1'b0;
      psum_base         <= '0;
      psum_words        <= '0;
      resumed           <= 1'b0;
      save_skip         <= 1'b0;
      start_index       <= '0;
      start_half        <= 1'b0;
      yielded           <= 1'b0;
      discard_sent      <= 1'b0;
      faulted           <= 1'b0;
      fault_code_q      <= FAULT_NONE;
      fault_addr_q      <= '0;
      committed_load    <= 1'b0;
      committed_compute <= 1'b0;
      committed_store   <= 1'b0;
      released          <= 1'b0;
      commit_load       <= 1'b0;
      commit_compute    <= 1'b0;
      commit_store      <= 1'b0;
      shadow_release    <= 1'b0;
      tile_abort        <= '0;
      load.discard      <= 1'b0;
      load.discard_ctx  <= '0;
      complete          <= 1'b0;
      complete_fault    <= 1'b0;
      complete_wait     <= 1'b0;
      complete_preempt  <= 1'b0;
      fault_valid       <= 1'b0;
      fault_code        <= FAULT_NONE;
      fault_ring        <= '0;
      fault_desc        <= '0;
      fault_addr        <= '0;
      ring_done         <= '0;
      layer_done        <= 1'b0;
    end else begin
      commit_load      <= 1'b0;
      commit_compute   <= 1'b0;
      commit_store     <= 1'b0;
      shadow_release   <= 1'b0;
      tile_abort       <= '0;
      load.discard     <= 1'b0;
      complete         <= 1'b0;
      complete_fault   <= 1'b0;
      complete_wait    <= 1'b0;
      complete_preempt <= 1'b0;
      fault_valid      <= 1'b0;
      ring_done        <= '0;
      layer_done       <= 1'b0;

      if (new_fault && !faulted) begin
        faulted      <= 1'b1;
        fault_code_q <= new_fault_code;
        fault_addr_q <= new_fault_addr;
      end

      // EARLY LOAD COMMIT
      if (early_start) commit_load <= 1'b1;
      if (early_discard) begin
        load.discard     <= 1'b1;
        load.discard_ctx <= early_ring;
      end

      // STORE GROUP COMMIT
      // The shadow is released only once all three groups have taken it.
      if (store_commit_open && !committed_store && store.idle) begin
        commit_store    <= 1'b1;
        committed_store <= 1'b1;
      end
      if (store_commit_open && committed_load && committed_compute && committed_store && !released) begin
        shadow_release <= 1'b1;
        released       <= 1'b1;
      end

      unique case (state)
        // The ring scheduler sees a fault one cycle after complete, so nothing is taken in that cycle.
        B_IDLE: begin
          if (entry_ready && !complete) begin
            ring           <= entry_ring;
            irq_flag       <= entry_irq;
            is_layer       <= entry_layer && !entry_fault;
            node_mask      <= entry_node_mask & NODE_PRESENT;
            reduce_mask    <= entry_reduce_mask;
            count_m1       <= entry_tile_count_m1;
            has_static     <= entry_static_load;
            has_tile_load  <= entry_tile_load;
            has_store      <= entry_store;
            desc_addr      <= entry_desc_addr;
            kind           <= entry_type;
            sem_dest       <= entry_sem[1:0];
            sem_index      <= entry_sem[7:4];
            sem_count      <= entry_sem[15:8];
            parked         <= 1'b0;
            entry_position <= entry_index;
            psum_writer    <= entry_psum_writer;
            psum_base      <= entry_psum_base;
            psum_words     <= entry_psum_words;
            resumed        <= 1'b0;
            save_skip      <= 1'b0;
            yielded        <= 1'b0;
            discard_sent   <= 1'b0;
            start_index    <= '0;
            start_half     <= 1'b0;
            if (entry_resume) begin
              start_index <= entry_replay ? replay_index : ctx_tile[entry_ring];
              start_half  <= ctx_half[entry_ring] ^ entry_replay;
              resumed     <= 1'b1;
            end
            faulted           <= entry_fault;
            fault_code_q      <= entry_fault_code;
            fault_addr_q      <= entry_fault_addr;
            committed_load    <= early_taken;
            committed_compute <= 1'b0;
            committed_store   <= 1'b0;
            released          <= 1'b0;
            if (entry_fault) state <= B_END;
            else if (entry_layer) state <= B_COMMIT;
            else if (entry_type inside {ENTRY_SIGNAL, ENTRY_WAIT, ENTRY_FENCE}) state <= B_SYNC;
            else state <= B_END;
          end
        end

        B_SYNC: begin
          unique case (kind)
            ENTRY_SIGNAL: if (sem_signal_ready) state <= B_END;
            ENTRY_WAIT: begin
              if (sem_faulted[sem_index]) begin
                faulted      <= 1'b1;
                fault_code_q <= FAULT_SEMAPHORE;
                fault_addr_q <= '0;
              end else if (!sem_take_done) begin
                parked <= 1'b1;
              end
              state <= B_END;
            end
            default:      if (sync_ready) state <= B_END;
          endcase
        end

        // Each group commits once its own engine is quiet. The store group can
        // follow in B_RUN, because writes of a context that gave way may still
        // wait for their B responses.
        B_COMMIT: begin
          if (!committed_load && load.idle) begin
            commit_load    <= 1'b1;
            committed_load <= 1'b1;
          end
          if (!committed_compute && nodes_empty) begin
            commit_compute    <= 1'b1;
            committed_compute <= 1'b1;
          end
          if (committed_load && committed_compute) state <= B_RUN;
        end

        B_RUN: begin
          if (faulted || new_fault) state <= B_FLUSH;
          else if (layer_complete) state <= B_END;
          else if (preempt_now) begin
            save_skip <= psum_writer && !save_needed;
            state     <= B_YIELD;
          end
        end

        // No new load or tile. The running tile, its stores and the save
        // finish, and the loads in flight are discarded.
        B_YIELD: begin
          if (!discard_sent && !load.job_valid) begin
            load.discard     <= 1'b1;
            load.discard_ctx <= ring;
            discard_sent     <= 1'b1;
          end
          if (faulted || new_fault) begin
            state <= B_FLUSH;
          end else if (discard_sent && !load.discard && (load.idle || early) && !tile_running && store_queue_empty &&
                       unread_none && committed_store && !(move_pending && !move_restore)) begin
            yielded <= 1'b1;
            state   <= B_END;
          end
        end

        // Wait for a load job on offer to be taken and for an early load to be
        // dropped, then flush the tile and the loads.
        B_FLUSH: begin
          if (!load.job_valid && !early) begin
            tile_abort       <= NODE_PRESENT;
            load.discard     <= 1'b1;
            load.discard_ctx <= ring;
            state            <= B_DRAIN;
          end
        end

        B_DRAIN: begin
          if (flush_clear && tile_abort == '0 && !load.discard && (committed_store || !is_layer)) state <= B_END;
        end

        B_END: begin
          complete         <= 1'b1;
          complete_fault   <= faulted;
          complete_wait    <= parked;
          complete_preempt <= yielded && !faulted;
          fault_valid      <= faulted;
          fault_code       <= fault_code_q;
          fault_ring       <= ring;
          fault_desc       <= desc_addr;
          fault_addr       <= fault_addr_q;
          ring_done[ring]  <= irq_flag && !faulted && !parked && !yielded;
          layer_done       <= is_layer && !faulted && !yielded;
          state            <= B_IDLE;
        end

        default: state <= B_IDLE;
      endcase

      if (late_fault) begin
        fault_valid <= 1'b1;
        fault_code  <= late_code;
        fault_ring  <= late_ring;
        fault_desc  <= ctx_desc[late_ring];
        fault_addr  <= late_addr;
      end
    end
  end

  assign idle = state == B_IDLE && !complete && settling == '0 && !settle_valid && !early;

  // ==========================================================================
  // EARLY LOAD COMMIT
  // ==========================================================================
  cn_cmd_early u_early (
      .clk          (clk),
      .rst_n        (rst_n),
      .open         (state == B_YIELD && discard_sent && !faulted && !new_fault),
      .old_ring     (ring),
      .old_ended    (state == B_END),
      .old_faulted  (faulted || new_fault || state inside {B_FLUSH, B_DRAIN}),
      .entry_ready  (entry_ready),
      .entry_ring   (entry_ring),
      .entry_layer  (entry_layer && !entry_fault),
      .entry_restore(restore_needed),
      .entry_accept (entry_accept),
      .job_valid    (load.job_valid),
      .load_idle    (load.idle),
      .load_discard (load.discard),
      .start        (early_start),
      .active       (early),
      .ring         (early_ring),
      .issue        (early_issue),
      .issue_tiles  (early_issue_tiles),
      .discard      (early_discard),
      .taken        (early_taken),
      .busy         (early_busy),
      .write_hold   (load.write_hold)
  );

endmodule
