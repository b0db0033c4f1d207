// Layer sequencer: entry take, configuration commit, preemption and context records, and the layer's end.
module cn_cmd_layer
  import cn_pkg::*;
#(
    parameter int unsigned NODES = 8
) (
    input logic clk,
    input logic rst_n,
    // entry from the front end
    input logic entry_ready,
    output logic entry_accept,
    input logic [RING_ID_W-1:0] entry_ring,
    input logic entry_irq,
    input logic entry_layer,
    input cn_entry_type_e entry_type,
    input logic [15:0] entry_sem,
    input logic entry_fault,
    input cn_fault_e entry_fault_code,
    input logic [AXI_ADDR_W-1:0] entry_desc_addr,
    input logic [AXI_ADDR_W-1:0] entry_fault_addr,
    input logic [MAX_NODES-1:0] entry_node_mask,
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
    // tile loop
    output logic take,  // pulse, the entry is taken
    output logic load_begin,  // pulse, the load pointer takes the entry
    output logic [TILE_LEVELS-1:0][7:0] resume_tile,  // first tile of a resumed entry, else zero
    output logic resume_half,
    output logic resume_replay,  // the first tile of the resume is the previous row tile again
    input logic replay_pending,  // that tile has not started yet
    output logic idle_state,
    output logic commit_state,
    output logic run_state,
    output logic yield_state,
    output logic flush_state,
    output logic faulted,
    input logic new_fault,
    input cn_fault_e new_fault_code,
    input logic [AXI_ADDR_W-1:0] new_fault_addr,
    input logic nodes_flushed,
    input logic [TILE_LEVELS-1:0][7:0] compute_index,
    input logic compute_half,
    input logic compute_at_start,
    input logic computes_started_all,
    input logic tile_running,
    output logic early,  // the load pointer belongs to the next entry
    output logic early_issue,
    output logic early_issue_tiles,
    output logic restore_offer,  // a restore job is ready
    output logic restoring,  // restore jobs left or in flight
    input logic restore_taken,
    input logic restore_done,
    output logic unread_none,  // every store job taken has read the GLB
    output logic unread_one,
    output logic store_error,  // a write of the layer failed
    input logic store_push,
    input logic [TILE_LEVELS-1:0][7:0] run_index,
    input logic tile_half,
    // DMA engines
    input logic load_job_valid,
    input logic load_idle,
    output logic load_discard,
    output logic [RING_ID_W-1:0] load_discard_ctx,
    output cn_stream_cfg_t load_restore_cfg,
    output logic [NUM_RINGS-1:0] load_write_hold,
    cn_store_if.cmd store,
    // nodes
    output logic [MAX_NODES-1:0] tile_abort,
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

  localparam logic [MAX_NODES-1:0] NODE_PRESENT = MAX_NODES'((1 << NODES) - 1);

  layer_state_e                    state;
  logic           [ RING_ID_W-1:0] ring;
  logic                            irq_flag;
  logic                            is_layer;
  logic           [AXI_ADDR_W-1:0] desc_addr;
  logic                            parked;
  logic                            sync_fault;
  logic                            sync_done;
  logic           [RING_IDX_W-1:0] entry_position;  // ring entry index of the layer
  logic                            psum_writer;
  logic           [ GLB_ROW_W-1:0] psum_base;
  logic           [   GLB_ROW_W:0] psum_words;
  logic                            resumed;  // started from the record of its ring
  logic                            save_skip;  // the save area already holds this context
  logic                            running;  // in B_RUN with no fault
  logic                            preempt_now;

  cn_fault_e                       fault_code_q;
  logic           [AXI_ADDR_W-1:0] fault_addr_q;

  logic                            committed_load;
  logic                            committed_compute;
  logic                            committed_store;
  logic                            yielded;  // the layer gave way to a higher ring
  logic                            store_commit_open;
  logic                            nodes_empty;
  logic                            entry_resume;  // the entry matches the record of its ring
  logic                            early_start;
  logic                            early_discard;
  logic                            early_taken;
  logic                            early_busy;
  logic           [ RING_ID_W-1:0] early_ring;

  assign exec_valid = state != B_IDLE || complete;
  assign exec_ring = ring;
  assign entry_accept = state == B_IDLE && entry_ready && !complete && !early_busy;
  assign nodes_empty = &(tile_empty | ~NODE_PRESENT);
  assign store_commit_open = is_layer && !(state inside {B_IDLE, B_SYNC, B_END});

  // ==========================================================================
  // TILE LOOP
  // ==========================================================================
  assign take = state == B_IDLE && entry_ready && !complete;
  assign load_begin = early_start || (entry_accept && !early_taken);
  assign idle_state = state == B_IDLE;
  assign commit_state = state == B_COMMIT;
  assign run_state = state == B_RUN;
  assign yield_state = state == B_YIELD;
  assign flush_state = state == B_FLUSH;
  assign running = state == B_RUN && !faulted && !new_fault;

  // save and restore jobs
  logic                            move_start;
  logic                            move_clear;
  logic                            move_restore;  // the jobs are a restore, else a save
  logic                            move_offer;
  logic                            move_finished;
  logic                            move_pending;
  logic                            save_offer;
  logic                            save_fire;
  logic                            save_started;
  logic                            save_held;  // a save job is on offer and not yet taken
  cn_stream_cfg_t                  move_cfg;

  // store pointer
  logic                            store_queue_empty;
  logic                            ring_acked;
  logic                            ack_own;
  logic                            late_fault;  // a write of a context that gave way failed
  logic           [ RING_ID_W-1:0] late_ring;
  cn_fault_e                       late_code;
  logic           [AXI_ADDR_W-1:0] late_addr;

  // ==========================================================================
  // CONFIGURATION COMMIT
  // ==========================================================================
  cn_cmd_commit u_commit (
      .clk              (clk),
      .rst_n            (rst_n),
      .take             (take),
      .early_taken      (early_taken),
      .early_start      (early_start),
      .commit_state     (commit_state),
      .store_open       (store_commit_open),
      .load_idle        (load_idle),
      .nodes_empty      (nodes_empty),
      .store_idle       (store.idle),
      .commit_load      (commit_load),
      .commit_compute   (commit_compute),
      .commit_store     (commit_store),
      .shadow_release   (shadow_release),
      .committed_load   (committed_load),
      .committed_compute(committed_compute),
      .committed_store  (committed_store)
  );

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

  assign store_error      = store.ack_done && store.ack_error && ack_own;

  // ==========================================================================
  // CONTEXT RECORDS
  // ==========================================================================
  cn_cmd_context u_context (
      .clk            (clk),
      .rst_n          (rst_n),
      .entry_ring     (entry_ring),
      .entry_layer    (entry_layer),
      .entry_fault    (entry_fault),
      .entry_desc_addr(entry_desc_addr),
      .entry_index    (entry_index),
      .entry_pool_rows(entry_pool_rows),
      .entry_resume   (entry_resume),
      .resume_tile    (resume_tile),
      .resume_half    (resume_half),
      .resume_replay  (resume_replay),
      .ended          (state == B_END),
      .gave_way       (yielded && !faulted),
      .save_skip      (save_skip),
      .ring           (ring),
      .desc_addr      (desc_addr),
      .position       (entry_position),
      .psum_writer    (psum_writer),
      .compute_index  (compute_index),
      .compute_half   (compute_half),
      .replay_pending (replay_pending),
      .late_fault     (late_fault),
      .late_ring      (late_ring),
      .ctx_valid      (ctx_valid),
      .ctx_saved      (ctx_saved),
      .ctx_desc       (ctx_desc),
      .ctx_tile       (ctx_tile),
      .ctx_index      (ctx_index)
  );

  // ==========================================================================
  // SIGNAL, WAIT AND FENCE
  // ==========================================================================
  cn_cmd_sync u_sync (
      .clk              (clk),
      .rst_n            (rst_n),
      .take             (take),
      .entry_type       (entry_type),
      .entry_sem        (entry_sem),
      .sync_state       (state == B_SYNC),
      .ring_acked       (ring_acked),
      .store_queue_empty(store_queue_empty),
      .sem_faulted      (sem_faulted),
      .sem_signal_valid (sem_signal_valid),
      .sem_signal_dest  (sem_signal_dest),
      .sem_signal_index (sem_signal_index),
      .sem_signal_ready (sem_signal_ready),
      .sem_take_valid   (sem_take_valid),
      .sem_take_index   (sem_take_index),
      .sem_take_count   (sem_take_count),
      .sem_take_done    (sem_take_done),
      .wait_index       (wait_index),
      .wait_count       (wait_count),
      .parked           (parked),
      .fault            (sync_fault),
      .done             (sync_done)
  );

  // ==========================================================================
  // LAYER STATE MACHINE
  // ==========================================================================
  logic layer_complete;
  logic flush_clear;
  logic discard_sent;

  assign layer_complete = computes_started_all && !tile_running && store_queue_empty && ring_acked &&
      !load_job_valid && committed_store;
  assign flush_clear = nodes_flushed && load_idle && store.idle && store_queue_empty;

  // PSUM SAVE AND RESTORE
  // A resumed layer that was saved restores when it is taken. Its restore
  // jobs follow the prologue, and no tile load or tile starts before they
  // are done.
  logic restore_needed;
  logic save_needed;

  assign restore_needed = entry_layer && !entry_fault && entry_psum_writer && ctx_valid[entry_ring] &&
      ctx_saved[entry_ring] && ctx_index[entry_ring] == entry_index && ctx_desc[entry_ring] == entry_desc_addr;
  assign save_needed = psum_writer && !(resumed && ctx_saved[ring] && compute_at_start);
  assign move_start = (entry_accept && restore_needed) || (running && !layer_complete && preempt_now && save_needed);
  assign move_clear = entry_accept && !restore_needed;
  assign restoring = move_restore && move_pending;
  assign restore_offer = move_restore && move_offer;
  // Every tile store has read the GLB before the first save job, so each
  // read_done after it belongs to the save.
  // A fault stops new save jobs, but a job already on offer stays there until
  // the DMA takes it, because a valid may not drop before its ready.
  assign save_offer = !move_restore && move_offer && (save_held || (state == B_YIELD && !faulted && !new_fault &&
      !tile_running && store_queue_empty && (unread_none || save_started)));
  assign move_finished = move_restore ? restore_done : store.read_done && !move_restore && move_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) move_restore <= 1'b0;
    else if (move_start) move_restore <= state == B_IDLE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || move_start) save_started <= 1'b0;
    else if (save_fire) save_started <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) save_held <= 1'b0;
    else save_held <= save_offer && !save_fire;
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
      .issued   (restore_taken || save_fire),
      .finished (move_finished),
      .job_cfg  (move_cfg),
      .pending  (move_pending)
  );

  assign load_restore_cfg = move_cfg;

  // PREEMPTION
  assign preempt_now = preempt_request && !computes_started_all;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state             <= B_IDLE;
      ring              <= '0;
      irq_flag          <= 1'b0;
      is_layer          <= 1'b0;
      node_mask         <= '0;
      desc_addr         <= '0;
      entry_position    <= '0;
      psum_writer       <= 1'b0;
      psum_base         <= '0;
      psum_words        <= '0;
      resumed           <= 1'b0;
      save_skip         <= 1'b0;
      yielded           <= 1'b0;
      discard_sent      <= 1'b0;
      faulted           <= 1'b0;
      fault_code_q      <= FAULT_NONE;
      fault_addr_q      <= '0;
      tile_abort        <= '0;
      load_discard      <= 1'b0;
      load_discard_ctx  <= '0;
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
      tile_abort       <= '0;
      load_discard     <= 1'b0;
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

      // EARLY LOAD DISCARD
      if (early_discard) begin
        load_discard     <= 1'b1;
        load_discard_ctx <= early_ring;
      end

      unique case (state)
        // The ring scheduler sees a fault one cycle after complete, so nothing is taken in that cycle.
        B_IDLE: begin
          if (entry_ready && !complete) begin
            ring              <= entry_ring;
            irq_flag          <= entry_irq;
            is_layer          <= entry_layer && !entry_fault;
            node_mask         <= entry_node_mask & NODE_PRESENT;
            desc_addr         <= entry_desc_addr;
            entry_position    <= entry_index;
            psum_writer       <= entry_psum_writer;
            psum_base         <= entry_psum_base;
            psum_words        <= entry_psum_words;
            resumed           <= entry_resume;
            save_skip         <= 1'b0;
            yielded           <= 1'b0;
            discard_sent      <= 1'b0;

            faulted           <= entry_fault;
            fault_code_q      <= entry_fault_code;
            fault_addr_q      <= entry_fault_addr;
            if (entry_fault) state <= B_END;
            else if (entry_layer) state <= B_COMMIT;
            else if (entry_type inside {ENTRY_SIGNAL, ENTRY_WAIT, ENTRY_FENCE}) state <= B_SYNC;
            else state <= B_END;
          end
        end

        B_SYNC: begin
          if (sync_fault) begin
            faulted      <= 1'b1;
            fault_code_q <= FAULT_SEMAPHORE;
            fault_addr_q <= '0;
          end
          if (sync_done) state <= B_END;
        end

        B_COMMIT: if (committed_load && committed_compute) state <= B_RUN;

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
          if (!discard_sent && !load_job_valid) begin
            load_discard     <= 1'b1;
            load_discard_ctx <= ring;
            discard_sent     <= 1'b1;
          end
          if (faulted || new_fault) begin
            state <= B_FLUSH;
          end else if (discard_sent && !load_discard && (load_idle || early) && !tile_running && store_queue_empty &&
                       unread_none && committed_store && !(move_pending && !move_restore)) begin
            yielded <= 1'b1;
            state   <= B_END;
          end
        end

        // Wait for a load job on offer to be taken and for an early load to be
        // dropped, then flush the tile and the loads.
        B_FLUSH: begin
          if (!load_job_valid && !early) begin
            tile_abort       <= NODE_PRESENT;
            load_discard     <= 1'b1;
            load_discard_ctx <= ring;
            state            <= B_DRAIN;
          end
        end

        B_DRAIN: begin
          if (flush_clear && tile_abort == '0 && !load_discard && !save_held && (committed_store || !is_layer))
            state <= B_END;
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
      .job_valid    (load_job_valid),
      .load_idle    (load_idle),
      .load_discard (load_discard),
      .start        (early_start),
      .active       (early),
      .ring         (early_ring),
      .issue        (early_issue),
      .issue_tiles  (early_issue_tiles),
      .discard      (early_discard),
      .taken        (early_taken),
      .busy         (early_busy),
      .write_hold   (load_write_hold)
  );

endmodule
