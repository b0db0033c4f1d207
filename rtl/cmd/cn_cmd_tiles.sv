// Tile loop of the running layer: the load and compute pointers, the node flush and fault detection.
module cn_cmd_tiles
  import cn_pkg::*;
#(
    parameter int unsigned NODES = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [31:0] tile_limit,
    input logic [31:0] watchdog_limit,
    input logic preempt_request,  // a higher ring has work
    // entry from the front end
    input logic [RING_ID_W-1:0] entry_ring,
    input logic entry_layer,
    input logic entry_fault,
    input logic [TILE_LEVELS-1:0] entry_reduce_mask,
    input logic [TILE_LEVELS-1:0][7:0] entry_tile_count_m1,
    input logic entry_static_load,
    input logic entry_tile_load,
    input logic entry_plain_load,
    input logic entry_plain_output,  // the output a tile writes has one copy
    input logic entry_store,
    // layer sequencer
    input logic take,  // pulse, the sequencer takes the entry
    input logic load_begin,  // pulse, the load pointer takes the entry
    input logic [TILE_LEVELS-1:0][7:0] resume_tile,  // first tile of a resumed entry, else zero
    input logic resume_half,
    input logic resume_replay,  // the first tile runs again without its store
    output logic replay_pending,
    input logic [RING_ID_W-1:0] ring,
    input logic [MAX_NODES-1:0] node_mask,
    input logic idle_state,
    input logic commit_state,
    input logic run_state,
    input logic yield_state,
    input logic flush_state,
    input logic faulted,
    output logic new_fault,
    output cn_fault_e new_fault_code,
    output logic [AXI_ADDR_W-1:0] new_fault_addr,
    output logic nodes_flushed,  // every node reported its flush done
    output logic [TILE_LEVELS-1:0][7:0] compute_index,  // next tile to start
    output logic compute_half,
    output logic compute_at_start,  // the compute pointer has not moved since the entry was taken
    output logic computes_started_all,
    output logic tile_running,
    // early load commit
    input logic early,  // the load pointer belongs to the next entry
    input logic early_issue,
    input logic early_issue_tiles,
    // psum restore
    input logic restore_offer,  // a restore job is ready
    input logic restoring,  // restore jobs left or in flight
    output logic restore_taken,  // pulse, the load engine took a restore job
    output logic restore_done,  // pulse, the load engine finished a restore job
    // store pointer
    input logic unread_none,
    input logic unread_one,
    input logic store_error,  // a write of the layer failed
    input cn_fault_e store_error_code,
    input logic [AXI_ADDR_W-1:0] store_error_addr,
    output logic store_push,  // a last tile with a store ended
    output logic [TILE_LEVELS-1:0][7:0] run_index,  // tile now running
    // load engine
    output logic load_job_valid,
    input logic load_job_ready,
    output logic load_job_prologue,
    output logic [TILE_LEVELS-1:0][7:0] load_job_tile,
    output logic load_job_half,
    output logic [RING_ID_W-1:0] load_job_ctx,
    output logic load_job_restore,
    input logic load_done,
    input logic load_done_error,
    input logic [RING_ID_W-1:0] load_done_ctx,
    input logic load_error,
    input logic [RING_ID_W-1:0] load_error_ctx,
    input logic [AXI_ADDR_W-1:0] load_error_addr,
    // nodes
    output logic tile_start,
    output logic tile_half,
    output logic tile_first,
    output logic tile_last,
    output logic [7:0] tile_rank,
    input logic [MAX_NODES-1:0] tile_done,
    input logic [MAX_NODES-1:0] tile_fault,
    input cn_fault_e [MAX_NODES-1:0] tile_fault_code,
    // status
    output logic tile_done_pulse,
    output logic tile_overrun,
    output logic [MAX_NODES-1:0] cluster_busy,
    output logic stall_load,  // the next tile waits for its load only
    output logic stall_store  // the next tile waits for a store to read the GLB
);

  typedef logic [TILE_LEVELS-1:0][7:0] tile_index_t;

  localparam logic [MAX_NODES-1:0] NODE_PRESENT = MAX_NODES'((1 << NODES) - 1);
  localparam int unsigned FLUSH_GUARD = 16;  // longer than the network flush window
  localparam int unsigned GUARD_W = $clog2(FLUSH_GUARD + 1);

  logic                          running;  // the layer runs with no fault
  logic        [TILE_LEVELS-1:0] reduce_mask;
  tile_index_t                   count_m1;
  logic                          has_static;
  logic                          has_tile_load;
  logic                          has_store;
  logic                          plain_output;
  tile_index_t                   start_index;  // first tile, nonzero on a resume
  logic                          start_half;
  logic                          abort_issue;
  logic                          tile_aborted;
  logic                          read_error_seen;  // a read of the load pointer's context failed
  logic        [ AXI_ADDR_W-1:0] read_error_addr;

  assign running = run_state && !faulted && !new_fault;

  // LAYER FIELDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reduce_mask   <= '0;
      count_m1      <= '0;
      has_static    <= 1'b0;
      has_tile_load <= 1'b0;
      has_store     <= 1'b0;
      plain_output  <= 1'b0;
      start_index   <= '0;
      start_half    <= 1'b0;
    end else if (take) begin
      reduce_mask   <= entry_reduce_mask;
      count_m1      <= entry_tile_count_m1;
      has_static    <= entry_static_load;
      has_tile_load <= entry_tile_load;
      has_store     <= entry_store;
      plain_output  <= entry_plain_output;
      start_index   <= resume_tile;
      start_half    <= resume_half;
    end
  end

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

  // ==========================================================================
  // LOAD POINTER
  // ==========================================================================
  // The pointer has its own copy of the layer fields, because the next layer
  // can take it over while the layer that gave way is still ending.
  logic        [RING_ID_W-1:0] load_ring;
  logic                        load_static;
  logic                        load_tile;
  logic                        load_plain;
  tile_index_t                 load_count_m1;
  tile_index_t                 load_index;
  logic                        load_half;
  logic                        loads_issued_all;
  logic                        prologue_issued;
  logic                        prologue_done;
  logic        [          1:0] load_lead;  // tile loads issued whose compute has not ended
  logic        [          1:0] loads_ready;  // tile loads done whose compute has not started
  logic                        load_issue;
  logic                        load_fire;
  logic                        load_done_here;
  logic                        compute_start;
  logic                        compute_end;
  logic                        restore_issue;
  logic                        load_open;  // a job may go to the load port after the prologue

  assign load_fire = load_job_valid && load_job_ready;
  assign load_done_here = load_done && load_done_ctx == load_ring && (!idle_state || early);
  assign load_open = (running || early_issue) && !load_job_valid && (!load_static || prologue_issued);
  assign load_issue = load_open && (running ? !restoring : early_issue_tiles) && load_tile && !loads_issued_all &&
      load_lead != (load_plain ? 2'd1 : 2'd2);
  assign restore_issue = load_open && running && restore_offer;
  assign restore_taken = load_fire && load_job_restore;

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
      load_job_valid    <= 1'b0;
      load_job_prologue <= 1'b0;
      load_job_tile     <= '0;
      load_job_half     <= 1'b0;
      load_job_ctx      <= '0;
      load_job_restore  <= 1'b0;
      load_index        <= '0;
      load_half         <= 1'b0;
      loads_issued_all  <= 1'b0;
      prologue_issued   <= 1'b0;
    end else begin
      if (load_fire) load_job_valid <= 1'b0;

      if (load_begin) begin
        load_index       <= resume_tile;
        load_half        <= resume_half;
        loads_issued_all <= 1'b0;
        prologue_issued  <= 1'b0;
      end else if ((running || early_issue) && !load_job_valid && load_static && !prologue_issued) begin
        load_job_valid    <= 1'b1;
        load_job_prologue <= 1'b1;
        load_job_tile     <= '0;
        load_job_half     <= 1'b0;
        load_job_ctx      <= load_ring;
        load_job_restore  <= 1'b0;
        prologue_issued   <= 1'b1;
      end else if (restore_issue) begin
        load_job_valid    <= 1'b1;
        load_job_prologue <= 1'b0;
        load_job_tile     <= '0;
        load_job_half     <= 1'b0;
        load_job_ctx      <= load_ring;
        load_job_restore  <= 1'b1;
      end else if (load_issue) begin
        load_job_valid    <= 1'b1;
        load_job_prologue <= 1'b0;
        load_job_restore  <= 1'b0;
        load_job_tile     <= load_index;
        load_job_half     <= load_half;
        load_job_ctx      <= load_ring;
        load_index        <= next_index(load_index, load_count_m1);
        load_half         <= !load_half;
        loads_issued_all  <= is_final(load_index, load_count_m1);
      end
    end
  end

  // job accounting; the load engine finishes its jobs in order
  assign restore_done = restoring && !early && load_done_here && !(load_static && !prologue_done);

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

  // ==========================================================================
  // COMPUTE POINTER
  // ==========================================================================
  logic                 previous_last;  // the tile before the next one stores
  logic                 replay_run;  // the running tile is the recomputed one
  logic [MAX_NODES-1:0] busy;
  logic [MAX_NODES-1:0] busy_next;
  logic                 inputs_ready;
  logic                 store_clear;
  logic                 compute_blocked_by_load;
  logic [         31:0] tile_cycles;
  logic                 tile_over;
  logic [         31:0] wait_cycles;
  logic                 input_timeout;
  logic                 tile_first_next;
  logic                 tile_last_next;
  logic [          7:0] tile_rank_next;

  assign inputs_ready = (!has_static || prologue_done) && !restoring && (!has_tile_load || loads_ready != '0);
  // A tile overwrites an output with one copy, so it waits for the store of
  // the tile before it. A double-buffered output only waits for the store of
  // the tile before that one.
  assign store_clear = (previous_last && !plain_output) ? unread_one : unread_none;
  // No tile starts in the cycle a preemption starts, so the context record
  // always names the first tile that did not start.
  assign compute_start = running && !preempt_request && !tile_running && !computes_started_all && inputs_ready &&
      store_clear;
  assign compute_blocked_by_load = run_state && !faulted && !tile_running && !computes_started_all &&
      store_clear && !inputs_ready;
  assign busy_next = abort_issue ? '0 : busy & ~tile_done;
  assign compute_end = tile_running && busy_next == '0 && (run_state || yield_state);
  assign compute_at_start = compute_index == start_index;

  // RECOMPUTED ROW TILE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay_pending <= 1'b0;
      replay_run     <= 1'b0;
    end else if (take) begin
      replay_pending <= resume_replay;
      replay_run     <= 1'b0;
    end else if (compute_start) begin
      replay_pending <= 1'b0;
      replay_run     <= replay_pending;
    end
  end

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
      if (commit_state) begin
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

  assign store_push   = compute_end && tile_last && has_store && !replay_run;
  assign cluster_busy = busy;
  assign stall_load   = compute_blocked_by_load;
  assign stall_store  = run_state && !faulted && !tile_running && !computes_started_all && !store_clear;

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

  // A request that arrives after the tile passed the limit aborts it at once.
  assign tile_aborted = preempt_request && tile_running && busy_next != '0 &&
      (tile_over || (tile_limit != '0 && tile_cycles == tile_limit));

  // ==========================================================================
  // FLUSH OF EVERY NODE
  // ==========================================================================
  // A word of the layer can still pass through the router of a node outside
  // the mask, so the flush goes to every node. A done pulse already on its
  // way when the abort is sent is ignored for the first cycles.
  logic [MAX_NODES-1:0] flush_wait;  // nodes whose flush has not reported done
  logic [  GUARD_W-1:0] flush_guard;

  assign abort_issue   = flush_state && !load_job_valid;
  assign nodes_flushed = flush_wait == '0 && flush_guard == '0;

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

  // ==========================================================================
  // FAULT DETECTION
  // ==========================================================================
  always_comb begin
    new_fault      = 1'b0;
    new_fault_code = FAULT_NONE;
    new_fault_addr = '0;
    if (load_error && load_error_ctx == ring) begin
      new_fault      = 1'b1;
      new_fault_code = yield_state ? FAULT_DISCARD_ERROR : FAULT_LOAD_ERROR;
      new_fault_addr = load_error_addr;
    end else if (load_done && load_done_ctx == ring && load_done_error && !early) begin
      new_fault      = 1'b1;
      new_fault_code = yield_state ? FAULT_DISCARD_ERROR : FAULT_LOAD_ERROR;
      new_fault_addr = read_error_seen ? read_error_addr : '0;
    end else if (read_error_seen && run_state) begin
      // a read of an early load failed before the layer was taken
      new_fault      = 1'b1;
      new_fault_code = FAULT_LOAD_ERROR;
      new_fault_addr = read_error_addr;
    end else if (store_error) begin
      new_fault      = 1'b1;
      new_fault_code = store_error_code;
      new_fault_addr = store_error_addr;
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
    if (!(run_state || yield_state)) new_fault = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_error_seen <= 1'b0;
      read_error_addr <= '0;
    end else if (load_begin) begin
      read_error_seen <= 1'b0;
    end else if (load_error && load_error_ctx == load_ring && !read_error_seen) begin
      read_error_seen <= 1'b1;
      read_error_addr <= load_error_addr;
    end
  end

endmodule
