// Ring scheduler: tail and state of the four rings and the priority pick.
module cn_cmd_sched
  import cn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_head,
    input logic [NUM_RINGS-1:0][3:0] ring_size_log2,
    input logic [NUM_RINGS-1:0] ring_clear,
    input logic serve,  // enable, not halted, GLB ready
    // front end
    input logic pick_ready,
    output logic pick_valid,
    output logic [RING_ID_W-1:0] pick_ring,
    output logic [RING_IDX_W-1:0] pick_index,
    output logic [NUM_RINGS-1:0] work,  // ring has an unfetched entry and is not FAULTED
    // entry in execution
    input logic exec_valid,
    input logic [RING_ID_W-1:0] exec_ring,
    input logic complete,  // pulse, entry of exec_ring finished
    input logic complete_fault,
    input logic complete_wait,  // the entry is a WAIT that blocked, TAIL stays
    input logic complete_preempt,  // the layer gave way to a higher ring, TAIL stays
    input logic [NUM_RINGS-1:0] settling,  // gave way, its writes still wait for B responses
    input logic settle_valid,  // pulse, every write of settle_ring is acknowledged
    input logic [RING_ID_W-1:0] settle_ring,
    input logic settle_fault,  // one of those writes failed
    input logic [3:0] wait_index,
    input logic [7:0] wait_count,
    input logic [NUM_SEMS-1:0][7:0] sem_count,
    input logic [NUM_SEMS-1:0] sem_faulted,
    output logic [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_tail,
    output cn_ring_state_e [NUM_RINGS-1:0] ring_state
);

  logic [NUM_RINGS-1:0][RING_IDX_W-1:0] fetch_index;
  logic [NUM_RINGS-1:0][RING_IDX_W-1:0] index_mask;
  logic [NUM_RINGS-1:0][RING_IDX_W-1:0] tail_next;
  logic [RING_ID_W-1:0]                 first_ring;
  logic [NUM_RINGS-1:0]                 waiting;
  logic [NUM_RINGS-1:0][           3:0] waiting_index;
  logic [NUM_RINGS-1:0][           7:0] waiting_count;
  logic [NUM_RINGS-1:0]                 wait_over;  // the blocked WAIT can complete or fault

  // WORK DETECTION
  // The entry in execution is still below TAIL, so the next fetch of its ring is one further on.
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_work
    logic executing;

    assign executing = exec_valid && exec_ring == RING_ID_W'(r);
    assign index_mask[r] = RING_IDX_W'((1 << ring_size_log2[r]) - 1);
    assign fetch_index[r] = (ring_tail[r] + RING_IDX_W'(executing)) & index_mask[r];
    assign tail_next[r] = (ring_tail[r] + 1'b1) & index_mask[r];
    assign wait_over[r]   = sem_faulted[waiting_index[r]] || sem_count[waiting_index[r]] >= waiting_count[r];
    assign work[r]        = ((ring_head[r] ^ fetch_index[r]) & index_mask[r]) != '0 && ring_state[r] != RING_FAULTED &&
        (!waiting[r] || wait_over[r]) && !settling[r];
  end

  always_comb begin
    first_ring = '0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) begin
      if (work[r]) first_ring = RING_ID_W'(r);
    end
  end

  // PICK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_ring  <= '0;
      pick_index <= '0;
    end else begin
      pick_valid <= pick_ready && !pick_valid && serve && |work;
      pick_ring  <= first_ring;
      pick_index <= fetch_index[first_ring];
    end
  end

  // TAIL AND STATE
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic completes;
    logic picked;
    logic starts;
    logic settles;

    assign completes = complete && exec_ring == RING_ID_W'(r);
    assign settles = settle_valid && settle_ring == RING_ID_W'(r);
    assign picked = pick_valid && pick_ring == RING_ID_W'(r);
    // A picked entry is only fetched ahead and can still be dropped for a
    // higher ring, so the ring shows RUNNING once its entry executes. A
    // ring marked RUNNING at the pick would never read PREEMPTED.
    assign starts    = exec_valid && !complete && exec_ring == RING_ID_W'(r) &&
        ring_state[r] inside {RING_IDLE, RING_WAITING, RING_PREEMPTED};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ring_tail[r]  <= '0;
        ring_state[r] <= RING_IDLE;
      end else begin
        if ((completes && !complete_wait && !complete_preempt) || (settles && settle_fault)) begin
          ring_tail[r] <= tail_next[r];
        end

        if (completes && complete_fault) begin
          ring_state[r] <= RING_FAULTED;
        end else if (completes && complete_wait) begin
          ring_state[r] <= RING_WAITING;
        end else if (completes && complete_preempt) begin
          ring_state[r] <= RING_YIELDING;
        end else if (settles) begin
          ring_state[r] <= settle_fault ? RING_FAULTED : RING_PREEMPTED;
        end else if (ring_clear[r] && ring_state[r] == RING_FAULTED) begin
          ring_state[r] <= RING_IDLE;
        end else if (starts) begin
          ring_state[r] <= RING_RUNNING;
        end else if (completes) begin
          ring_state[r] <= ((ring_head[r] ^ tail_next[r]) & index_mask[r]) != '0 ? RING_RUNNING : RING_IDLE;
        end
      end
    end

    // A blocked WAIT keeps its semaphore and count here so that the ring shows work again once it can proceed.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting[r]       <= 1'b0;
        waiting_index[r] <= '0;
        waiting_count[r] <= '0;
      end else if (completes && complete_wait) begin
        waiting[r]       <= 1'b1;
        waiting_index[r] <= wait_index;
        waiting_count[r] <= wait_count;
      end else if (picked) begin
        waiting[r] <= 1'b0;
      end
    end
  end

endmodule
