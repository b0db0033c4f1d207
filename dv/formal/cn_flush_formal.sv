// Abort flush proof harness: the credit hold of a network source outlasts every credit of a word sent before the abort.
module cn_flush_formal
  import cn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // command processor, free in every cycle
    input logic tile_abort,
    input logic tile_start,

    // network and cluster behaviour, free in every cycle, [0] fill network and [1] psum network
    input logic [1:0] send_request,
    input logic [1:0] source_finished,
    input logic [1:0] source_busy,       // a GLB access of the source's network stop is still outstanding
    input logic [1:0] destination_busy,
    input logic       cluster_pop,       // the PEs take the head word of a fill buffer during a tile
    input logic       drain_push,        // a drain step of the PEs
    input logic       drain_ready,
    input logic       cluster_finished
);

  localparam int unsigned NETWORKS = 2;
  localparam int unsigned FILL = 0;
  localparam int unsigned PSUM = 1;
  localparam int unsigned DRAIN_PES = 2;
  localparam int unsigned COUNT_W = 6;

  typedef enum logic [1:0] {
    TILE_IDLE,
    TILE_RUN,
    TILE_FLUSH
  } tile_state_e;

  typedef logic [COUNT_W-1:0] count_t;

  logic   [NETWORKS-1:0] source_flush;
  logic   [NETWORKS-1:0] destination_flush;
  logic   [NETWORKS-1:0] arrive;  // a word enters the cluster buffer
  logic   [NETWORKS-1:0] cluster_credit;
  logic   [NETWORKS-1:0] credit_in;
  logic   [NETWORKS-1:0] credit_full;
  count_t [NETWORKS-1:0] outstanding;  // arrived words whose credit has not reached the counter
  count_t [NETWORKS-1:0] outstanding_next;
  count_t [NETWORKS-1:0] stale;  // credits of words that arrived before the last abort, still on their way

  // ==========================================================================
  // NETWORK STOPS AND ROUTES
  // ==========================================================================
  // Each network has its own stops at the source and destination node. The
  // route is one hop east and the destination's local output. Words still on
  // a link at the abort are dropped there with their credits, so a longer
  // route adds no credit that can come back late.
  for (genvar k = 0; k < NETWORKS; k++) begin : g_network
    logic source_running;
    logic credit_ready;
    logic send;
    logic credit_out;
    cn_router_sel_t source_sel;
    cn_router_sel_t destination_sel;
    logic [NUM_DIRS-1:0][0:0] source_out_data;
    logic [NUM_DIRS-1:0] source_out_valid;
    logic [NUM_DIRS-1:0][0:0] destination_out_data;
    logic [NUM_DIRS-1:0] destination_out_valid;
    logic [3:0] destination_in_valid;

    /* verilator lint_off PINCONNECTEMPTY */
    cn_noc_tile_ctrl #(
        .PARTS(1)
    ) u_source_ctrl (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   (tile_start),
        .abort   (tile_abort),
        .involved(1'b1),
        .finished(source_finished[k]),
        .busy    (source_busy[k]),
        .flush   (source_flush[k]),
        .done    ()
    );

    cn_noc_tile_ctrl #(
        .PARTS(1)
    ) u_destination_ctrl (
        .clk     (clk),
        .rst_n   (rst_n),
        .start   (tile_start),
        .abort   (tile_abort),
        .involved(1'b0),
        .finished(1'b0),
        .busy    (destination_busy[k]),
        .flush   (destination_flush[k]),
        .done    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // A source sends only within a tile it was started for.
    always_ff @(posedge clk) begin
      if (!rst_n || source_flush[k]) begin
        source_running <= 1'b0;
      end else if (tile_start) begin
        source_running <= 1'b1;
      end
    end

    assign send = source_running && send_request[k] && credit_ready && !source_flush[k];

    cn_noc_credit #(
        .NODES(1)
    ) u_credit (
        .clk      (clk),
        .rst_n    (rst_n),
        .restore  (source_flush[k]),
        .dest     (1'b1),
        .send     (send),
        .credit_in(credit_in[k]),
        .ready    (credit_ready),
        .full     (credit_full[k])
    );

    always_comb begin
      source_sel = '0;
      source_sel[3*DIR_E+:3] = SEL_LOCAL;
      destination_sel = '0;
      destination_sel[3*DIR_L+:3] = SEL_WEST;
      destination_in_valid = '0;
      destination_in_valid[DIR_W] = source_out_valid[DIR_E];
    end

    cn_noc_router #(
        .WIDTH(1)
    ) u_source_router (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (source_flush[k]),
        .sel        (source_sel),
        .in_data    ('0),
        .in_valid   ('0),
        .local_data (1'b0),
        .local_valid(send),
        .out_data   (source_out_data),
        .out_valid  (source_out_valid)
    );

    cn_noc_router #(
        .WIDTH(1)
    ) u_destination_router (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (destination_flush[k]),
        .sel        (destination_sel),
        .in_data    ('0),
        .in_valid   (destination_in_valid),
        .local_data (1'b0),
        .local_valid(1'b0),
        .out_data   (destination_out_data),
        .out_valid  (destination_out_valid)
    );

    assign arrive[k] = destination_out_valid[DIR_L];

    // The destination's network stop registers the credit onto the credit wire.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        credit_out <= 1'b0;
      end else begin
        credit_out <= cluster_credit[k];
      end
    end

    assign credit_in[k] = credit_out;

    // Only the two outputs on the route are read.
    logic unused_route;
    assign unused_route = ^{source_out_data, destination_out_data, source_out_valid, destination_out_valid};
  end

  // ==========================================================================
  // DESTINATION CLUSTER
  // ==========================================================================
  // The tile state follows the cluster's own: an abort flushes until the
  // buffers are empty, and a word found outside a tile is discarded.
  tile_state_e state;
  logic flushing;
  logic [3:0] fill_credit;
  logic [3:0] fill_empty;
  logic drain_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= TILE_IDLE;
    end else if (tile_abort) begin
      state <= TILE_FLUSH;
    end else begin
      case (state)
        TILE_IDLE:  if (tile_start) state <= TILE_RUN;
        TILE_RUN:   if (cluster_finished) state <= TILE_IDLE;
        TILE_FLUSH: if ((&fill_empty) && drain_empty) state <= TILE_IDLE;
        default:    state <= TILE_IDLE;
      endcase
    end
  end

  assign flushing = state == TILE_FLUSH || (state == TILE_IDLE && !tile_start);

  // No PE is enabled, so a fill word leaves when the tile lets the PEs take
  // it or when it is discarded, whatever its tags.
  /* verilator lint_off PINCONNECTEMPTY */
  cn_cluster_fill #(
      .PES(1)
  ) u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (state == TILE_RUN && cluster_pop),
      .discard     (flushing),
      .port_valid  ({3'b000, arrive[FILL]}),
      .port_data   ('0),
      .port_credit (fill_credit),
      .buffer_empty(fill_empty),
      .pe_enable   (1'b0),
      .cluster     ('0),
      .iact_room   ('0),
      .wgt_room    ('0),
      .iact_write  (),
      .iact_entry  (),
      .wgt_write   (),
      .wgt_entry   ()
  );

  // The drain adds a psum network word to every drained word, so its buffer
  // pops as the PEs drain, or when it is discarded.
  cn_cluster_drain #(
      .PES(DRAIN_PES)
  ) u_drain (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (tile_abort),
      .discard       (flushing),
      .pe_enable     ('1),
      .group_log2    (3'd0),
      .net_in        (1'b1),
      .glb_in        (1'b0),
      .push          (drain_push),
      .push_data     ('0),
      .step_pop      (),
      .net_valid     (arrive[PSUM]),
      .net_data      ('0),
      .net_credit    (cluster_credit[PSUM]),
      .net_empty     (drain_empty),
      .glb_valid     (1'b0),
      .glb_data      ('0),
      .glb_ready     (),
      .out_valid     (),
      .out_word_valid(),
      .out_data      (),
      .out_ready     (drain_ready),
      .idle          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign cluster_credit[FILL] = fill_credit[0];

  // ==========================================================================
  // STALE CREDITS
  // ==========================================================================
  // Words reach the cluster and return their credits in order, so the first
  // credits after an abort are those of words that arrived before it.
  always_comb begin
    for (int k = 0; k < NETWORKS; k++) begin
      outstanding_next[k] = outstanding[k] + count_t'(arrive[k]) - count_t'(credit_in[k]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      stale <= '0;
    end else begin
      outstanding <= outstanding_next;
      for (int k = 0; k < NETWORKS; k++) begin
        if (tile_abort) stale[k] <= outstanding_next[k];
        else if (credit_in[k] && stale[k] != '0) stale[k] <= stale[k] - 1'b1;
      end
    end
  end

  // ==========================================================================
  // ASSUMPTIONS
  // ==========================================================================
  // The command processor starts a tile only after every node has ended the
  // last one, so never while a flush runs, and never with an abort.
  logic flushing_any;

  assign flushing_any = tile_abort || (source_flush != '0) || (destination_flush != '0);

`ifdef FORMAL
  logic initial_cycle;
  initial initial_cycle = 1'b1;
  always @(posedge clk) initial_cycle <= 1'b0;
  always_comb assume (rst_n == !initial_cycle);

  assume property (@(posedge clk) !tile_start || !flushing_any);
`else
  assume property (@(posedge clk) disable iff (!rst_n) tile_start |-> !flushing_any);
`endif

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // The counter is held full while a stale credit can still arrive, and the
  // hold ends only after the last one.
  for (genvar k = 0; k < NETWORKS; k++) begin : g_check
`ifdef FORMAL
    assert property (@(posedge clk) !rst_n || stale[k] == '0 || source_flush[k]);
`else
    assert property (@(posedge clk) disable iff (!rst_n) stale[k] != '0 |-> source_flush[k])
    else $error("a credit of a word sent before the abort arrives after the hold");
`endif
  end

  // The credit status and the other fill ports are not needed here.
  logic unused_status;
  assign unused_status = ^{credit_full, fill_credit[3:1]};

endmodule
