// Abort flush proof harness: the credit hold of a network source outlasts every credit of a word sent before the abort.
module cn_flush_formal
  import cn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // command processor, free in every cycle
    input logic tile_abort,
    input logic tile_start,

    // network and cluster behaviour, free in every cycle
    input logic send_request,
    input logic source_finished,
    input logic source_busy,       // a GLB read of the source node is still outstanding
    input logic destination_busy,
    input logic cluster_pop,       // the PEs take the head word during a tile
    input logic cluster_finished
);

  localparam int unsigned COUNT_W = 6;

  typedef enum logic [1:0] {
    TILE_IDLE,
    TILE_RUN,
    TILE_FLUSH
  } tile_state_e;

  typedef logic [COUNT_W-1:0] count_t;

  // ==========================================================================
  // SOURCE NODE
  // ==========================================================================
  logic source_flush;
  logic destination_flush;
  logic source_running;
  logic credit_ready;
  logic credit_full;
  logic credit_in;
  logic send;

  /* verilator lint_off PINCONNECTEMPTY */
  cn_noc_tile_ctrl #(
      .PARTS(1)
  ) u_source_ctrl (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (tile_start),
      .abort   (tile_abort),
      .involved(1'b1),
      .finished(source_finished),
      .busy    (source_busy),
      .flush   (source_flush),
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
      .busy    (destination_busy),
      .flush   (destination_flush),
      .done    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A source sends only within a tile it was started for.
  always_ff @(posedge clk) begin
    if (!rst_n || source_flush) begin
      source_running <= 1'b0;
    end else if (tile_start) begin
      source_running <= 1'b1;
    end
  end

  assign send = source_running && send_request && credit_ready && !source_flush;

  cn_noc_credit #(
      .NODES(1)
  ) u_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .restore  (source_flush),
      .dest     (1'b1),
      .send     (send),
      .credit_in(credit_in),
      .ready    (credit_ready),
      .full     (credit_full)
  );

  // ==========================================================================
  // ROUTE
  // ==========================================================================
  // One hop east and the destination's local output. Words still on a link
  // at the abort are dropped there with their credits, so a longer route adds
  // no credit that can come back late.
  cn_router_sel_t source_sel;
  cn_router_sel_t destination_sel;
  logic [NUM_DIRS-1:0][0:0] source_out_data;
  logic [NUM_DIRS-1:0] source_out_valid;
  logic [NUM_DIRS-1:0][0:0] destination_out_data;
  logic [NUM_DIRS-1:0] destination_out_valid;
  logic [3:0] destination_in_valid;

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
      .flush      (source_flush),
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
      .flush      (destination_flush),
      .sel        (destination_sel),
      .in_data    ('0),
      .in_valid   (destination_in_valid),
      .local_data (1'b0),
      .local_valid(1'b0),
      .out_data   (destination_out_data),
      .out_valid  (destination_out_valid)
  );

  // ==========================================================================
  // DESTINATION CLUSTER
  // ==========================================================================
  // The tile state follows the cluster's own: an abort flushes until the
  // buffers are empty, and a word found outside a tile is discarded.
  tile_state_e state;
  logic flushing;
  logic [3:0] port_valid;
  logic [3:0] port_credit;
  logic [3:0] buffer_empty;
  logic credit_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= TILE_IDLE;
    end else if (tile_abort) begin
      state <= TILE_FLUSH;
    end else begin
      case (state)
        TILE_IDLE:  if (tile_start) state <= TILE_RUN;
        TILE_RUN:   if (cluster_finished) state <= TILE_IDLE;
        TILE_FLUSH: if (&buffer_empty) state <= TILE_IDLE;
        default:    state <= TILE_IDLE;
      endcase
    end
  end

  assign flushing   = state == TILE_FLUSH || (state == TILE_IDLE && !tile_start);
  assign port_valid = {3'b000, destination_out_valid[DIR_L]};

  // No PE is enabled, so a word leaves when the tile lets the PEs take it or
  // when it is discarded, whatever its tags.
  /* verilator lint_off PINCONNECTEMPTY */
  cn_cluster_fill #(
      .PES(1)
  ) u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (state == TILE_RUN && cluster_pop),
      .discard     (flushing),
      .port_valid  (port_valid),
      .port_data   ('0),
      .port_credit (port_credit),
      .buffer_empty(buffer_empty),
      .pe_enable   (1'b0),
      .cluster     ('0),
      .iact_room   ('0),
      .wgt_room    ('0),
      .iact_write  (),
      .iact_entry  (),
      .wgt_write   (),
      .wgt_entry   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The destination's network stop registers the credit onto the credit wire.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_out <= 1'b0;
    end else begin
      credit_out <= port_credit[0];
    end
  end

  assign credit_in = credit_out;

  // ==========================================================================
  // STALE CREDITS
  // ==========================================================================
  // Words reach the cluster and return their credits in order, so the first
  // credits after an abort are those of words that arrived before it.
  count_t outstanding;  // arrived words whose credit has not reached the counter
  count_t outstanding_next;
  count_t stale;  // credits of words that arrived before the last abort, still on their way

  assign outstanding_next = outstanding + count_t'(port_valid[0]) - count_t'(credit_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      stale <= '0;
    end else begin
      outstanding <= outstanding_next;
      if (tile_abort) stale <= outstanding_next;
      else if (credit_in && stale != '0) stale <= stale - 1'b1;
    end
  end

  // ==========================================================================
  // ASSUMPTIONS
  // ==========================================================================
  // The command processor starts a tile only after every node has ended the
  // last one, so never while a flush runs, and never with an abort.
`ifdef FORMAL
  logic initial_cycle;
  initial initial_cycle = 1'b1;
  always @(posedge clk) initial_cycle <= 1'b0;
  always_comb assume (rst_n == !initial_cycle);

  assume property (@(posedge clk) !tile_start || !(tile_abort || source_flush || destination_flush));
`else
  assume property (@(posedge clk) disable iff (!rst_n) tile_start |-> !(tile_abort || source_flush || destination_flush));
`endif

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
  // The counter is held full while a stale credit can still arrive, and the
  // hold ends only after the last one.
`ifdef FORMAL
  assert property (@(posedge clk) !rst_n || stale == '0 || source_flush);
`else
  assert property (@(posedge clk) disable iff (!rst_n) stale != '0 |-> source_flush)
  else $error("a credit of a word sent before the abort arrives after the hold");
`endif

  // The credit status outputs are not needed here.
  logic unused_status;
  assign unused_status = ^{credit_full, source_out_data, destination_out_data, port_credit[3:1]};

endmodule
