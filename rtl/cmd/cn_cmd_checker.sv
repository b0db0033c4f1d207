// Handshake and sequencing assertions for cn_cmd, attached with bind.
module cn_cmd_checker
  import cn_pkg::*;
#(
    parameter int unsigned NODES = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    // fetch
    input logic                            fetch_req_valid,
    input logic                            fetch_req_ready,
    input logic           [AXI_ADDR_W-1:0] fetch_req_addr,
    input logic           [           3:0] fetch_req_beats,
    input logic                            fetch_req_id,
    // load
    input logic                            load_job_valid,
    input logic                            load_job_ready,
    input logic                            load_job_prologue,
    input logic           [          31:0] load_job_tile,
    input logic                            load_job_half,
    input logic                            load_idle,
    input logic           [ NUM_RINGS-1:0] load_write_hold,
    input logic                            load_job_restore,
    // store
    input logic                            store_job_valid,
    input logic                            store_job_ready,
    input logic           [          31:0] store_job_tile,
    input logic                            store_job_half,
    input logic                            store_idle,
    // nodes
    input logic           [ MAX_NODES-1:0] tile_start,
    input logic           [ MAX_NODES-1:0] tile_abort,
    input logic           [ MAX_NODES-1:0] tile_done,
    input logic           [ MAX_NODES-1:0] tile_empty,
    // configuration
    input logic                            cfg_valid,
    input logic                            commit_load,
    input logic                            commit_compute,
    input logic                            commit_store,
    // psum restore between the layer sequencer and the tile loop
    input logic                            idle_state,
    input logic                            restore_offer,
    input logic                            restoring,
    input logic                            restore_taken,
    input logic                            restore_done,
    // group commits, context records and semaphore requests of the layer sequencer
    input logic                            take,
    input logic                            commit_state,
    input logic                            shadow_release,
    input logic           [ RING_ID_W-1:0] entry_ring,
    input logic                            resume_replay,
    input logic           [ NUM_RINGS-1:0] ctx_valid,
    input logic           [ NUM_RINGS-1:0] ctx_saved,
    input logic                            sem_signal_valid,
    input logic                            sem_take_valid,
    input logic                            fence_sync,         // a FENCE in the sync state
    input logic                            ring_writes_done,   // every write of its ring acknowledged
    // status
    input cn_ring_state_e [ NUM_RINGS-1:0] ring_state,
    input logic                            fault_valid,
    input cn_fault_e                       fault_code
);

  localparam logic [MAX_NODES-1:0] NODE_PRESENT = MAX_NODES'((1 << NODES) - 1);

  // FETCH REQUESTS
  assert property (@(posedge clk) disable iff (!rst_n) fetch_req_valid && !fetch_req_ready |=> fetch_req_valid &&
      $stable(
      fetch_req_addr
  ) && $stable(
      fetch_req_beats
  ) && $stable(
      fetch_req_id
  ))
  else $error("fetch request dropped or changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n) fetch_req_valid |-> fetch_req_beats inside {[4'd1 : 4'd8]} &&
      fetch_req_addr[4:0] == '0 && {1'b0, fetch_req_addr[11:5]} + 8'(fetch_req_beats) <= 8'd128)
  else $error("fetch request not aligned, too long or crossing 4 KiB");

  // LOAD AND STORE JOBS
  assert property (@(posedge clk) disable iff (!rst_n) load_job_valid && !load_job_ready |=> load_job_valid && $stable(
      load_job_prologue
  ) && $stable(
      load_job_tile
  ) && $stable(
      load_job_half
  ))
  else $error("load job dropped or changed before ready");
  assert property (@(posedge clk) disable iff (!rst_n) store_job_valid && !store_job_ready |=> store_job_valid &&
      $stable(
      store_job_tile
  ) && $stable(
      store_job_half
  ))
  else $error("store job dropped or changed before ready");

  // CONFIGURATION COMMITS
  assert property (@(posedge clk) disable iff (!rst_n) commit_load |-> load_idle)
  else $error("load configuration committed while the load engine is busy");
  assert property (@(posedge clk) disable iff (!rst_n) commit_store |-> store_idle)
  else $error("store configuration committed while the store engine is busy");
  assert property (@(posedge clk) disable iff (!rst_n) commit_compute |-> (tile_empty | ~NODE_PRESENT) == '1)
  else $error("compute configuration committed while a node is not empty");
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid |-> !commit_load && !commit_compute && !commit_store)
  else $error("shadow written in the cycle of a commit");

  // COMPUTE TILES
  logic [MAX_NODES-1:0] running;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= '0;
    else running <= (running | tile_start | tile_abort) & ~tile_done;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (tile_start & running) == '0)
  else $error("tile started on a node that still runs one");
  assert property (@(posedge clk) disable iff (!rst_n) tile_abort != '0 |-> tile_abort == NODE_PRESENT)
  else $error("flush sent to only some of the nodes");
  assert property (@(posedge clk) disable iff (!rst_n) (tile_start & ~NODE_PRESENT) == '0)
  else $error("tile started on an absent node");
  assert property (@(posedge clk) disable iff (!rst_n) tile_start != '0 |-> !commit_compute)
  else $error("compute commit in the cycle of a tile start");

  // EARLY LOAD COMMIT
  // Held rows go to the GLB only once the old tile has ended, so no tile of
  // the new layer can start or commit before that.
  assert property (@(posedge clk) disable iff (!rst_n) load_write_hold != '0 |-> tile_start == '0 && !commit_compute)
  else $error("tile start or compute commit while a context's loads are held");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(load_write_hold))
  else $error("loads of two contexts held at once");

  // PSUM RESTORE
  // The sequencer holds each restore job on offer until the tile loop has put
  // it on the load port and the load engine has taken it.
  assert property (@(posedge clk) disable iff (!rst_n) restore_offer && !restore_taken && !idle_state |=> restore_offer)
  else $error("restore job withdrawn before the load engine took it");
  assert property (@(posedge clk) disable iff (!rst_n) restore_taken |-> restore_offer)
  else $error("restore job taken without an offer");
  assert property (@(posedge clk) disable iff (!rst_n) restore_taken |=> !restore_offer)
  else $error("restore job still on offer after the load engine took it");
  assert property (@(posedge clk) disable iff (!rst_n) load_job_valid && load_job_restore |-> restoring)
  else $error("restore job on the load port outside a restore");
  assert property (@(posedge clk) disable iff (!rst_n) restore_done |-> restoring)
  else $error("restore done outside a restore");
  assert property (@(posedge clk) disable iff (!rst_n) restoring |-> tile_start == '0)
  else $error("tile started before the restore was done");

  // GROUP COMMITS
  logic released;  // the shadow of the taken entry went back to the front end

  always_ff @(posedge clk) begin
    if (!rst_n || take) released <= 1'b0;
    else if (shadow_release) released <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) commit_compute |-> $past(commit_state))
  else $error("compute configuration committed outside the commit state");
  assert property (@(posedge clk) disable iff (!rst_n) shadow_release |-> !released)
  else $error("shadow released twice for one entry");

  // CONTEXT RECORDS
  assert property (@(posedge clk) disable iff (!rst_n) (ctx_saved & ~ctx_valid) == '0)
  else $error("psum save recorded without a valid context record");
  assert property (@(posedge clk) disable iff (!rst_n) take && resume_replay |-> ctx_valid[entry_ring])
  else $error("row tile replayed without a context record");

  // SEMAPHORE REQUESTS
  assert property (@(posedge clk) disable iff (!rst_n) !(sem_signal_valid && sem_take_valid))
  else $error("SIGNAL and WAIT requests in one cycle");
  // The FENCE does not wait for the writes of its ring, because no entry of a
  // ring is taken before they are acknowledged.
  assert property (@(posedge clk) disable iff (!rst_n) fence_sync |-> ring_writes_done)
  else $error("FENCE taken while a write of its ring lacks its B response");

  // RING STATES
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    assert property (@(posedge clk) disable iff (!rst_n) ring_state[r] inside {RING_IDLE, RING_RUNNING,
        RING_WAITING, RING_PREEMPTED, RING_FAULTED, RING_YIELDING})
    else $error("ring %0d in an undefined state", r);
    assert property (@(posedge clk) disable iff (!rst_n) ring_state[r] == RING_YIELDING && $past(
        ring_state[r]
    ) != RING_YIELDING |-> $past(
        ring_state[r]
    ) == RING_RUNNING)
    else $error("ring %0d YIELDING without RUNNING before it", r);
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        ring_state[r]
    ) == RING_YIELDING |-> ring_state[r] inside {RING_YIELDING, RING_PREEMPTED, RING_FAULTED})
    else $error("ring %0d left YIELDING other than to PREEMPTED or FAULTED", r);
  end

  // FAULTS
  assert property (@(posedge clk) disable iff (!rst_n) fault_valid |-> fault_code != FAULT_NONE)
  else $error("fault reported without a code");

endmodule
