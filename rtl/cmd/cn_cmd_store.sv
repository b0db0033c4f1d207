// Store pointer, per-ring write counts and the settling of contexts that gave way.
module cn_cmd_store
  import cn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RING_ID_W-1:0] ring,
    input logic clear,  // a new layer starts its tile loop
    input logic push,  // a last tile with a store ended
    input logic [TILE_LEVELS-1:0][7:0] push_tile,
    input logic push_half,
    input logic committed,  // store group of the layer committed
    input logic save_offer,
    input cn_stream_cfg_t save_cfg,
    input logic own_active,  // the layer runs or gives way
    input logic yield_end,  // pulse, the layer gave way and ended
    input logic record_busy,  // the fault record outputs are in use
    cn_store_if.cmd store,
    output logic save_fire,
    output logic queue_empty,
    output logic unread_none,  // every taken job has read the GLB
    output logic unread_one,  // at most one has not
    output logic ring_acked,  // every write of ring has its B response
    output logic ack_own,  // the oldest unacknowledged job is ring's
    output logic [NUM_RINGS-1:0] settling,  // gave way, writes still without B response
    output logic settle_valid,  // pulse, the writes of settle_ring are all acknowledged
    output logic [RING_ID_W-1:0] settle_ring,
    output logic settle_fault,  // one of them failed, the ring faults
    output logic late_fault,  // pulse, record the failure of late_ring
    output logic [RING_ID_W-1:0] late_ring,
    output cn_fault_e late_code,
    output logic [AXI_ADDR_W-1:0] late_addr
);

  localparam int unsigned STORE_QUEUE = 2;
  localparam int unsigned ACK_QUEUE = 16;  // more than the DMA holds
  localparam int unsigned UNREAD_W = 4;  // two tile stores or eight save jobs
  localparam int unsigned STORE_JOB_W = TILE_LEVELS * 8 + 1;
  localparam int unsigned ACK_W = 8;

  // ==========================================================================
  // STORE POINTER
  // ==========================================================================
  logic [        STORE_JOB_W-1:0]            store_head;
  // Two entries cover every store job that can wait, so the queue never fills.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      store_queue_full;
  logic [                    1:0]            store_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      store_fire;
  logic [           UNREAD_W-1:0]            stores_unread;
  logic [          NUM_RINGS-1:0][ACK_W-1:0] ring_unacked;  // store and save jobs without every B response
  logic [          RING_ID_W-1:0]            ack_ring;  // ring of the oldest job without its B responses
  logic                                      ack_error_late;  // a write of a context that already ended failed
  // The DMA holds fewer jobs than the queue, so it never fills or underflows.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                      ack_queue_full;
  logic                                      ack_queue_empty;
  logic [$clog2(ACK_QUEUE+1)-1:0]            ack_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign store_fire = store.job_valid && store.job_ready;

  cn_fifo #(
      .WIDTH(STORE_JOB_W),
      .DEPTH(STORE_QUEUE)
  ) u_store_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (push),
      .push_data({push_tile, push_half}),
      .full     (store_queue_full),
      .pop      (store_fire && !queue_empty),
      .pop_data (store_head),
      .empty    (queue_empty),
      .count    (store_queue_count)
  );

  // a save is offered only once the queue is empty
  assign store.job_valid = (!queue_empty && committed) || save_offer;
  assign store.job_tile  = queue_empty ? '0 : store_head[STORE_JOB_W-1:1];
  assign store.job_half  = !queue_empty && store_head[0];
  assign store.job_ctx   = ring;
  assign store.job_save  = queue_empty;
  assign store.save_cfg  = save_cfg;
  assign save_fire       = save_offer && store.job_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) stores_unread <= '0;
    else if (clear) stores_unread <= '0;
    else stores_unread <= stores_unread + UNREAD_W'(push || save_fire) - UNREAD_W'(store.read_done);
  end

  assign unread_none = stores_unread == '0;
  assign unread_one  = stores_unread <= UNREAD_W'(1);

  // PER-RING WRITE ACCOUNTING
  // The DMA acknowledges store jobs in the order it took them, so the ring of
  // each taken job is queued and the oldest one names the ring of ack_done.
  cn_fifo #(
      .WIDTH(RING_ID_W),
      .DEPTH(ACK_QUEUE)
  ) u_ack_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (store_fire),
      .push_data(store.job_ctx),
      .full     (ack_queue_full),
      .pop      (store.ack_done),
      .pop_data (ack_ring),
      .empty    (ack_queue_empty),
      .count    (ack_queue_count)
  );

  assign ack_own = ack_ring == ring && own_active;
  assign ring_acked = ring_unacked[ring] == '0;
  // An error of a faulted context is dropped, as its fault is already recorded.
  assign ack_error_late = store.ack_done && store.ack_error && (settling[ack_ring] || (yield_end && ack_ring == ring));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_unacked <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        ring_unacked[r] <= ring_unacked[r] + ACK_W'((push || save_fire) && ring == RING_ID_W'(r)) -
            ACK_W'(store.ack_done && ack_ring == RING_ID_W'(r));
      end
    end
  end

  // ==========================================================================
  // SETTLING CONTEXTS
  // ==========================================================================
  // A context that gave way ends once its stores and save have read the GLB.
  // Its ring reads YIELDING and is not picked until every one of its writes
  // has a B response, and then reads PREEMPTED, or FAULTED on a write error.
  logic                                      settle_take;
  logic      [NUM_RINGS-1:0]                 settle_ready;
  logic      [NUM_RINGS-1:0]                 settle_error;  // a write failed after the context ended
  cn_fault_e [NUM_RINGS-1:0]                 settle_code;
  logic      [NUM_RINGS-1:0][AXI_ADDR_W-1:0] settle_addr;
  logic      [RING_ID_W-1:0]                 settle_next;

  always_comb begin
    settle_next = '0;
    for (int r = 0; r < NUM_RINGS; r++) settle_ready[r] = settling[r] && ring_unacked[r] == '0;
    for (int r = NUM_RINGS - 1; r >= 0; r--) begin
      if (settle_ready[r]) settle_next = RING_ID_W'(r);
    end
  end

  // The fault record outputs are busy in B_END, so a settle waits a cycle.
  assign settle_take = settle_ready != '0 && !record_busy;
  assign late_fault  = settle_take && settle_error[settle_next];
  assign late_ring   = settle_next;
  assign late_code   = settle_code[settle_next];
  assign late_addr   = settle_addr[settle_next];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settling     <= '0;
      settle_valid <= 1'b0;
      settle_ring  <= '0;
      settle_fault <= 1'b0;
      settle_error <= '0;
      settle_code  <= {NUM_RINGS{FAULT_NONE}};
      settle_addr  <= '0;
    end else begin
      settle_valid <= settle_take;
      if (settle_take) begin
        settle_ring               <= settle_next;
        settle_fault              <= settle_error[settle_next];
        settling[settle_next]     <= 1'b0;
        settle_error[settle_next] <= 1'b0;
      end
      if (yield_end) settling[ring] <= 1'b1;
      if (ack_error_late && !settle_error[ack_ring]) begin
        settle_error[ack_ring] <= 1'b1;
        settle_code[ack_ring]  <= store.error_code;
        settle_addr[ack_ring]  <= store.error_addr;
      end
    end
  end

endmodule
