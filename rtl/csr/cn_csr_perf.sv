// Performance counters, 64 bits each, with a snapshot of the upper word per counter.
module cn_csr_perf
  import cn_pkg::*;
#(
    localparam int unsigned COUNTERS = 24,
    localparam int unsigned INDEX_W  = 5
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           clear,
           cn_perf_if.csr                                  events,
    input  logic           [MAX_NODES-1:0]                 cluster_busy,
    input  logic                                           stall_load,
    input  logic                                           stall_store,
    input  logic                                           layer_done,
    input  logic                                           tile_done,
    input  logic                                           commit,             // a layer's compute group committed
    input  logic           [RING_ID_W-1:0]                 commit_ring,
    input  logic           [          4:0]                 ecc_corrected,
    input  logic                                           ecc_uncorrectable,
    input  cn_ring_state_e [NUM_RINGS-1:0]                 ring_state,
    input  logic           [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_head,
    input  logic           [NUM_RINGS-1:0][RING_IDX_W-1:0] ring_tail,
    input  logic                                           read_low,           // PERF_LO of read_index is read
    input  logic           [  INDEX_W-1:0]                 read_index,
    output logic           [         31:0]                 low_word,
    output logic           [         31:0]                 high_word
);

  localparam int unsigned C_CYCLES = 0;
  localparam int unsigned C_BUSY = 1;
  localparam int unsigned C_MAC_ACTIVE = 9;
  localparam int unsigned C_STALL_INPUT = 10;
  localparam int unsigned C_STALL_DRAIN = 11;
  localparam int unsigned C_STALL_LOAD = 12;
  localparam int unsigned C_STALL_STORE = 13;
  localparam int unsigned C_READ_BYTES = 14;
  localparam int unsigned C_WRITE_BYTES = 15;
  localparam int unsigned C_READS_MAX = 16;
  localparam int unsigned C_LAYERS = 17;
  localparam int unsigned C_TILES = 18;
  localparam int unsigned C_PREEMPTIONS = 19;
  localparam int unsigned C_PREEMPT_MAX = 20;
  localparam int unsigned C_ECC_CORRECTED = 21;
  localparam int unsigned C_ECC_UNCORRECTABLE = 22;
  localparam int unsigned C_FIRST_WRITE_MAX = 23;

  localparam int unsigned STEP_W = 6;  // largest increment is 32 bytes
  localparam int unsigned OUTSTANDING_W = 7;

  // ==========================================================================
  // EVENT REGISTERS
  // ==========================================================================
  // Events are registered, then summed, then added, so no source path reaches a counter adder.
  logic [MAX_NODES-1:0] busy_q;
  logic [MAX_NODES-1:0] step_q;
  logic [MAX_NODES-1:0] stall_input_q;
  logic [MAX_NODES-1:0] stall_drain_q;
  logic                 stall_load_q;
  logic                 stall_store_q;
  logic                 read_beat_q;
  logic                 write_beat_q;
  logic                 layer_done_q;
  logic                 tile_done_q;
  logic [          4:0] ecc_corrected_q;
  logic                 ecc_uncorrectable_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_q              <= '0;
      step_q              <= '0;
      stall_input_q       <= '0;
      stall_drain_q       <= '0;
      stall_load_q        <= 1'b0;
      stall_store_q       <= 1'b0;
      read_beat_q         <= 1'b0;
      write_beat_q        <= 1'b0;
      layer_done_q        <= 1'b0;
      tile_done_q         <= 1'b0;
      ecc_corrected_q     <= '0;
      ecc_uncorrectable_q <= 1'b0;
    end else begin
      busy_q              <= cluster_busy;
      step_q              <= events.step;
      stall_input_q       <= events.stall_input;
      stall_drain_q       <= events.stall_drain;
      stall_load_q        <= stall_load;
      stall_store_q       <= stall_store;
      read_beat_q         <= events.read_beat;
      write_beat_q        <= events.write_beat;
      layer_done_q        <= layer_done;
      tile_done_q         <= tile_done;
      ecc_corrected_q     <= ecc_corrected;
      ecc_uncorrectable_q <= ecc_uncorrectable;
    end
  end

  // ==========================================================================
  // READS IN FLIGHT
  // ==========================================================================
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [OUTSTANDING_W-1:0] outstanding_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(events.read_issue) - OUTSTANDING_W'(events.read_finish);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) outstanding_max <= '0;
    else if (outstanding > outstanding_max) outstanding_max <= outstanding;
  end

  // ==========================================================================
  // PREEMPTION
  // ==========================================================================
  logic [NUM_RINGS-1:0]       has_work;
  logic [NUM_RINGS-1:0]       higher_work;
  logic [NUM_RINGS-1:0]       was_preempted;
  logic [NUM_RINGS-1:0]       was_running;
  logic [NUM_RINGS-1:0]       giving_way;  // RUNNING, or YIELDING after it
  logic [NUM_RINGS-1:0]       was_giving_way;
  logic [NUM_RINGS-1:0]       enters_preempted;
  logic [NUM_RINGS-1:0][31:0] latency;
  logic [          2:0]       preempt_count;
  logic [         31:0]       latency_max;

  always_comb begin
    preempt_count = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      has_work[r] = ring_head[r] != ring_tail[r] && ring_state[r] != RING_WAITING && ring_state[r] != RING_FAULTED;
      higher_work[r] = 1'b0;
      for (int q = 0; q < r; q++) higher_work[r] |= has_work[q];
      giving_way[r] = ring_state[r] inside {RING_RUNNING, RING_YIELDING};
      enters_preempted[r] = ring_state[r] == RING_PREEMPTED && !was_preempted[r];
      preempt_count += 3'(enters_preempted[r]);
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        was_preempted[r]  <= 1'b0;
        was_running[r]    <= 1'b0;
        was_giving_way[r] <= 1'b0;
        latency[r]        <= '0;
      end else begin
        was_preempted[r]  <= ring_state[r] == RING_PREEMPTED;
        was_running[r]    <= ring_state[r] == RING_RUNNING;
        was_giving_way[r] <= giving_way[r];
        if (!giving_way[r]) latency[r] <= '0;
        else if ((higher_work[r] || latency[r] != '0) && latency[r] != '1) latency[r] <= latency[r] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      latency_max <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (enters_preempted[r] && was_giving_way[r] && latency[r] > latency_max) latency_max <= latency[r];
      end
    end
  end

  // ==========================================================================
  // FIRST GLB WRITE AFTER A PREEMPTION
  // ==========================================================================
  // One measurement at a time. It starts in the same cycle as the preemption
  // latency and ends at the first GLB row write of the DMA or the first busy
  // cluster once a layer of a higher ring has committed. It is dropped when
  // the ring that gave way runs again first.
  logic                 first_armed;
  logic                 first_committed;
  logic [RING_ID_W-1:0] first_ring;
  logic [         31:0] first_latency;
  logic [         31:0] first_max;
  logic                 first_start;
  logic [RING_ID_W-1:0] first_start_ring;
  logic                 first_end;
  logic                 first_drop;

  always_comb begin
    first_start      = 1'b0;
    first_start_ring = '0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_state[r] == RING_RUNNING && higher_work[r] && latency[r] == '0) begin
        first_start      = 1'b1;
        first_start_ring = RING_ID_W'(r);
      end
    end
  end

  assign first_end  = first_armed && first_committed && (events.glb_write || cluster_busy != '0);
  assign first_drop = first_armed && !first_committed && ring_state[first_ring] == RING_RUNNING &&
      !was_running[first_ring];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      first_armed     <= 1'b0;
      first_committed <= 1'b0;
      first_ring      <= '0;
      first_latency   <= '0;
    end else if (first_end || first_drop) begin
      first_armed     <= 1'b0;
      first_committed <= 1'b0;
    end else if (!first_armed && first_start) begin
      first_armed     <= 1'b1;
      first_committed <= 1'b0;
      first_ring      <= first_start_ring;
      first_latency   <= 32'd1;
    end else if (first_armed) begin
      if (commit && commit_ring < first_ring) first_committed <= 1'b1;
      if (first_latency != '1) first_latency <= first_latency + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) first_max <= '0;
    else if (first_end && first_latency > first_max) first_max <= first_latency;
  end

  // ==========================================================================
  // INCREMENTS
  // ==========================================================================
  logic [COUNTERS-1:0][STEP_W-1:0] step;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      step <= '0;
    end else begin
      step           <= '0;
      step[C_CYCLES] <= STEP_W'(1);
      for (int n = 0; n < MAX_NODES; n++) step[C_BUSY+n] <= STEP_W'(busy_q[n]);
      step[C_MAC_ACTIVE]        <= STEP_W'($countones(step_q));
      step[C_STALL_INPUT]       <= STEP_W'($countones(stall_input_q));
      step[C_STALL_DRAIN]       <= STEP_W'($countones(stall_drain_q));
      step[C_STALL_LOAD]        <= STEP_W'(stall_load_q);
      step[C_STALL_STORE]       <= STEP_W'(stall_store_q);
      step[C_READ_BYTES]        <= read_beat_q ? STEP_W'(AXI_BEAT_BYTES) : '0;
      step[C_WRITE_BYTES]       <= write_beat_q ? STEP_W'(AXI_BEAT_BYTES) : '0;
      step[C_LAYERS]            <= STEP_W'(layer_done_q);
      step[C_TILES]             <= STEP_W'(tile_done_q);
      step[C_PREEMPTIONS]       <= STEP_W'(preempt_count);
      step[C_ECC_CORRECTED]     <= STEP_W'(ecc_corrected_q);
      step[C_ECC_UNCORRECTABLE] <= STEP_W'(ecc_uncorrectable_q);
    end
  end

  // ==========================================================================
  // COUNTERS
  // ==========================================================================
  // Each counter is two 32-bit halves with the carry registered between them.
  // A snapshot is taken one cycle after the PERF_LO read, once a carry from
  // the value that was read has reached the upper half.
  logic [COUNTERS-1:0][31:0] count_low;
  logic [COUNTERS-1:0][31:0] count_high;
  logic [COUNTERS-1:0]       carry;
  logic [COUNTERS-1:0][31:0] snapshot;
  logic                      snapshot_take;
  logic [ INDEX_W-1:0]       snapshot_index;

  for (genvar i = 0; i < COUNTERS; i++) begin : g_counter
    logic [32:0] sum;

    assign sum = {1'b0, count_low[i]} + 33'(step[i]);

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        count_low[i]  <= '0;
        count_high[i] <= '0;
        carry[i]      <= 1'b0;
        snapshot[i]   <= '0;
      end else begin
        if (i == C_READS_MAX) begin
          count_low[i] <= 32'(outstanding_max);
        end else if (i == C_PREEMPT_MAX) begin
          count_low[i] <= latency_max;
        end else if (i == C_FIRST_WRITE_MAX) begin
          count_low[i] <= first_max;
        end else begin
          count_low[i]  <= sum[31:0];
          carry[i]      <= sum[32];
          count_high[i] <= count_high[i] + 32'(carry[i]);
        end
        if (snapshot_take && snapshot_index == INDEX_W'(i)) snapshot[i] <= count_high[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_take  <= 1'b0;
      snapshot_index <= '0;
    end else begin
      snapshot_take  <= read_low;
      snapshot_index <= read_index;
    end
  end

  assign low_word  = 32'(read_index) < COUNTERS ? count_low[read_index] : '0;
  assign high_word = 32'(read_index) < COUNTERS ? snapshot[read_index] : '0;

endmodule
