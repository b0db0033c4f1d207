// Psum chain proof harness: every member's contribution reaches its chain end's sum exactly once on a 2 x 2 mesh.
module cn_chain_formal
  import cn_pkg::*;
#(
    parameter int unsigned SEQ_W = 4  // drain number width, words a node drains before it stops
) (
    input logic clk,
    input logic rst_n,

    // layer, held from the first cycle after reset
    input logic [31:0] table_word,
    input logic [3:0] node_mask,
    input logic [SEQ_W-1:0] track_seq,  // drain number of the tracked contributions

    // environment, free in every cycle
    input logic [3:0] drain_valid,
    input logic [3:0] drain_pair,   // two words in one transfer, chain starts only

    output logic legal
);

  localparam int unsigned MESH_ROWS = 2;
  localparam int unsigned MESH_COLS = 2;
  localparam int unsigned NODES = MESH_ROWS * MESH_COLS;
  localparam int unsigned SUM_W = 32;  // lane 0 of a psum word
  localparam int unsigned FIELD_W = SUM_W / NODES;
  localparam int unsigned SEQ_LAST = (1 << SEQ_W) - 2;  // room for the second word of a pair
  localparam int unsigned CFG_STEPS = 4;
  localparam int unsigned STEP_W = 3;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [SUM_W-1:0] sum_t;

  // Word i of node n contributes 1 to field n of lane 0 when i is the tracked
  // drain number, and 0 otherwise. The adds are plain integer adds, so a
  // contribution lost, added twice or added to another word shows in the sum.
  function automatic sum_t contribution(input int unsigned node, input seq_t seq, input seq_t tracked);
    return (seq == tracked) ? sum_t'(1) << (FIELD_W * node) : '0;
  endfunction

  // ==========================================================================
  // ROUTING TABLE AND CHAINS
  // ==========================================================================
  logic [NODES-1:0] entry_valid;
  logic [NODES-1:0][NODE_ID_W-1:0] entry_source;
  cn_router_sel_t [NODES-1:0] router_sel;
  logic route_legal;

  cn_noc_formal_route #(
      .MESH_ROWS(MESH_ROWS),
      .MESH_COLS(MESH_COLS),
      .UNICAST  (1'b1)
  ) u_route (
      .table_word  (table_word),
      .node_mask   (node_mask),
      .entry_valid (entry_valid),
      .entry_source(entry_source),
      .router_sel  (router_sel),
      .legal       (route_legal)
  );

  logic [NODES-1:0] from_net;  // the table names a source for this node
  logic [NODES-1:0] to_net;  // this node is a source
  logic [NODES-1:0][1:0] next_node;
  logic [NODES-1:0][1:0] chain_end;
  sum_t [NODES-1:0] expected;  // fields of every member of the chain that ends here
  logic acyclic;

  always_comb begin
    to_net = '0;
    next_node = '0;
    for (int n = 0; n < NODES; n++) begin
      from_net[n] = entry_valid[n];
      for (int d = 0; d < NODES; d++) begin
        if (entry_valid[d] && entry_source[d] == NODE_ID_W'(n)) begin
          to_net[n] = 1'b1;
          next_node[n] = 2'(d);
        end
      end
    end

    // A chain at 2 x 2 has at most three links.
    for (int n = 0; n < NODES; n++) begin
      chain_end[n] = 2'(n);
      for (int k = 0; k < NODES - 1; k++) begin
        if (to_net[chain_end[n]]) chain_end[n] = next_node[chain_end[n]];
      end
    end

    acyclic  = 1'b1;
    expected = '0;
    for (int n = 0; n < NODES; n++) begin
      if (node_mask[n]) begin
        if (to_net[chain_end[n]]) acyclic = 1'b0;
        expected[chain_end[n]] = expected[chain_end[n]] | (sum_t'(1) << (FIELD_W * n));
      end
    end
  end

  assign legal = route_legal && acyclic;

  // ==========================================================================
  // CONFIGURATION SEQUENCE
  // ==========================================================================
  // The psum reader and writer stay disabled and no tile starts, so every
  // drain word either leaves on the network or is the chain end's sum.
  logic [STEP_W-1:0] cfg_step;
  logic configured;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_step <= '0;
    end else if (cfg_step != STEP_W'(CFG_STEPS)) begin
      cfg_step <= cfg_step + 1'b1;
    end
  end

  assign configured = cfg_step == STEP_W'(CFG_STEPS);

  cn_cfg_if cfg[NODES] ();
  cn_tile_if tile[NODES] ();

  for (genvar n = 0; n < NODES; n++) begin : g_cfg
    always_comb begin
      cfg[n].valid = rst_n && cfg_step < STEP_W'(CFG_STEPS - 1);
      cfg[n].addr  = '0;
      cfg[n].data  = '0;
      case (cfg_step)
        3'd0: begin
          cfg[n].addr = CFG_ADDR_W'(DW_FLAGS);
          cfg[n].data = {6'd0, DRAIN_PPU, 12'd0, node_mask, 8'd0};
        end
        3'd1: begin
          cfg[n].addr = CFG_ADDR_W'(DW_ROUTE + PLANE_PSUM);
          cfg[n].data = table_word;
        end
        3'd2: begin
          cfg[n].addr = CFG_ADDR_W'(CFG_ROUTER_BASE + PLANE_PSUM * MAX_NODES + n);
          cfg[n].data = 32'(router_sel[n]);
        end
        default: ;
      endcase
      cfg[n].commit_load = 1'b0;
      cfg[n].commit_compute = rst_n && cfg_step == STEP_W'(CFG_STEPS - 1);
      cfg[n].commit_store = 1'b0;
    end
  end

  for (genvar n = 0; n < NODES; n++) begin : g_tile
    assign tile[n].start = 1'b0;
    assign tile[n].half = 1'b0;
    assign tile[n].first = 1'b1;
    assign tile[n].last = 1'b1;
    assign tile[n].abort = 1'b0;
    assign tile[n].watchdog_limit = '0;
    assign tile[n].rank = '0;
  end

  // ==========================================================================
  // MESH AND CLUSTER MODELS
  // ==========================================================================
  logic [NODES-1:0][3:0][PSUM_WORD_W-1:0] link_out_data;
  logic [NODES-1:0][3:0] link_out_valid;
  logic [NODES-1:0][3:0][PSUM_WORD_W-1:0] link_in_data;
  logic [NODES-1:0][3:0] link_in_valid;
  logic [NODES-1:0] credit_out;
  logic [MAX_NODES-1:0] credit_wire;

  assign credit_wire = MAX_NODES'(credit_out);

  logic [NODES-1:0] arrive;
  logic [NODES-1:0] nearly_full;
  logic [NODES-1:0] overflow;  // a word arrives at a full cluster buffer
  logic [NODES-1:0] final_valid;  // the chain end hands a sum on
  logic [NODES-1:0] final_pair;
  seq_t [NODES-1:0] final_seq;
  sum_t [NODES-1:0][1:0] final_sum;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    localparam int unsigned ROW = n / MESH_COLS;
    localparam int unsigned COL = n % MESH_COLS;
    localparam bit HAS_N = ROW > 0;
    localparam bit HAS_S = ROW + 1 < MESH_ROWS;
    localparam bit HAS_W = COL > 0;
    localparam bit HAS_E = COL + 1 < MESH_COLS;
    localparam int unsigned NODE_N = HAS_N ? n - MESH_COLS : n;
    localparam int unsigned NODE_S = HAS_S ? n + MESH_COLS : n;
    localparam int unsigned NODE_W = HAS_W ? n - 1 : n;
    localparam int unsigned NODE_E = HAS_E ? n + 1 : n;

    cn_glb_port_if glb_rd ();
    cn_glb_port_if glb_wr ();
    cn_noc_port_if #(.WIDTH(PSUM_WORD_W)) cluster_psum ();
    cn_psum_in_if glb_psum ();
    cn_drain_if drain ();

    // NEIGHBOUR LINKS
    assign link_in_data[n][DIR_N]  = HAS_N ? link_out_data[NODE_N][DIR_S] : '0;
    assign link_in_valid[n][DIR_N] = HAS_N ? link_out_valid[NODE_N][DIR_S] : 1'b0;
    assign link_in_data[n][DIR_S]  = HAS_S ? link_out_data[NODE_S][DIR_N] : '0;
    assign link_in_valid[n][DIR_S] = HAS_S ? link_out_valid[NODE_S][DIR_N] : 1'b0;
    assign link_in_data[n][DIR_E]  = HAS_E ? link_out_data[NODE_E][DIR_W] : '0;
    assign link_in_valid[n][DIR_E] = HAS_E ? link_out_valid[NODE_E][DIR_W] : 1'b0;
    assign link_in_data[n][DIR_W]  = HAS_W ? link_out_data[NODE_W][DIR_E] : '0;
    assign link_in_valid[n][DIR_W] = HAS_W ? link_out_valid[NODE_W][DIR_E] : 1'b0;

    // NETWORK STOP
    cn_pnoc #(
        .NODE     (n),
        .MESH_ROWS(MESH_ROWS),
        .MESH_COLS(MESH_COLS)
    ) u_stop (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg           (cfg[n]),
        .tile          (tile[n]),
        .glb_rd        (glb_rd),
        .glb_wr        (glb_wr),
        .cluster_psum  (cluster_psum),
        .glb_psum      (glb_psum),
        .drain         (drain),
        .mesh_in_data  (link_in_data[n]),
        .mesh_in_valid (link_in_valid[n]),
        .mesh_out_data (link_out_data[n]),
        .mesh_out_valid(link_out_valid[n]),
        .credit_out    (credit_out[n]),
        .credit_in     (credit_wire)
    );

    assign glb_rd.gnt = 1'b0;
    assign glb_rd.rvalid = 1'b0;
    assign glb_rd.rdata = '0;
    assign glb_rd.rerr = 1'b0;
    assign glb_wr.gnt = 1'b0;
    assign glb_wr.rvalid = 1'b0;
    assign glb_wr.rdata = '0;
    assign glb_wr.rerr = 1'b0;
    assign glb_psum.ready = 1'b0;

    // The reader and writer are disabled, and the tile status is not used.
    /* verilator lint_off UNUSEDSIGNAL */
    logic ports_unused;
    assign ports_unused = glb_rd.req ^ glb_rd.we ^ (^glb_rd.addr) ^ (^glb_rd.wdata) ^ (^glb_rd.lane_we) ^
        glb_wr.req ^ glb_wr.we ^ (^glb_wr.addr) ^ (^glb_wr.wdata) ^ (^glb_wr.lane_we) ^ glb_psum.valid ^
        (^glb_psum.data) ^ tile[n].done ^ tile[n].empty ^ tile[n].fault ^ (^tile[n].fault_code);
    /* verilator lint_on UNUSEDSIGNAL */

    // CLUSTER PSUM BUFFER
    // Lane 0 is all the proof reads. The credit leaves a cycle after the pop,
    // as it does from the cluster drain.
    logic buffer_full;
    logic buffer_empty;
    logic buffer_take;
    logic buffer_credit;
    sum_t buffer_head;
    logic [$clog2(NOC_BUF_DEPTH+1)-1:0] buffer_count;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PSUM_WORD_W-1:SUM_W] arrive_upper;
    /* verilator lint_on UNUSEDSIGNAL */

    assign arrive[n] = cluster_psum.valid;
    assign arrive_upper = cluster_psum.data[PSUM_WORD_W-1:SUM_W];
    assign overflow[n] = cluster_psum.valid && buffer_full;
    assign nearly_full[n] = buffer_count >= $bits(buffer_count)'(NOC_BUF_DEPTH - 1);

    cn_fifo #(
        .WIDTH(SUM_W),
        .DEPTH(NOC_BUF_DEPTH)
    ) u_buffer (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (1'b0),
        .push     (cluster_psum.valid),
        .push_data(cluster_psum.data[SUM_W-1:0]),
        .full     (buffer_full),
        .pop      (buffer_take),
        .pop_data (buffer_head),
        .empty    (buffer_empty),
        .count    (buffer_count)
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        buffer_credit <= 1'b0;
      end else begin
        buffer_credit <= buffer_take;
      end
    end

    assign cluster_psum.credit = buffer_credit;

    // CLUSTER DRAIN
    // Drain words are numbered from the commit. A member of a chain adds the
    // next network word to each of its own, one word per cycle, and a chain
    // start may drain two words at once. An offer not taken is held.
    seq_t drained;
    logic hold;
    logic hold_pair;
    logic can_drain;
    logic offer;
    logic offer_pair;
    logic taken;
    sum_t [1:0] offer_sum;

    assign can_drain = configured && node_mask[n] && drained < seq_t'(SEQ_LAST) && (!from_net[n] || !buffer_empty);
    assign offer = hold || (drain_valid[n] && can_drain);
    assign offer_pair = hold ? hold_pair : drain_pair[n] && !from_net[n];
    assign taken = offer && (!to_net[n] || drain.ready);
    assign buffer_take = taken && from_net[n];

    always_comb begin
      offer_sum[0] = contribution(n, drained, track_seq);
      offer_sum[1] = contribution(n, drained + 1'b1, track_seq);
      if (from_net[n]) offer_sum[0] = offer_sum[0] + buffer_head;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drained <= '0;
        hold <= 1'b0;
        hold_pair <= 1'b0;
      end else begin
        if (taken) drained <= drained + (offer_pair ? seq_t'(2) : seq_t'(1));
        hold <= offer && !taken;
        hold_pair <= offer_pair;
      end
    end

    assign drain.valid = offer && to_net[n];
    assign drain.word_valid = {offer_pair, 1'b1};
    assign drain.data[0] = PSUM_WORD_W'(offer_sum[0]);
    assign drain.data[1] = PSUM_WORD_W'(offer_sum[1]);

    // A node that is no source hands its sums to the post-processor.
    assign final_valid[n] = taken && !to_net[n];
    assign final_pair[n] = offer_pair;
    assign final_seq[n] = drained;
    assign final_sum[n] = offer_sum;
  end

  // ==========================================================================
  // EXPECTED SUMS
  // ==========================================================================
  logic [NODES-1:0] first_ok;
  logic [NODES-1:0] second_ok;

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      first_ok[n]  = final_sum[n][0] == ((final_seq[n] == track_seq) ? expected[n] : '0);
      second_ok[n] = !final_pair[n] || final_sum[n][1] == ((final_seq[n] + 1'b1 == track_seq) ? expected[n] : '0);
    end
  end

  // ==========================================================================
  // ASSUMPTIONS
  // ==========================================================================
  logic [31:0] table_hold;
  logic [3:0] mask_hold;
  seq_t track_hold;
  logic layer_stable;

  always_ff @(posedge clk) begin
    table_hold <= table_word;
    mask_hold  <= node_mask;
    track_hold <= track_seq;
  end

  assign layer_stable = table_word == table_hold && node_mask == mask_hold && track_seq == track_hold;

`ifdef FORMAL
  // Reset is applied in the first cycle only.
  logic initial_cycle;
  initial initial_cycle = 1'b1;
  always @(posedge clk) initial_cycle <= 1'b0;
  always_comb assume (rst_n == !initial_cycle);

  assume property (@(posedge clk) initial_cycle || layer_stable);
  assume property (@(posedge clk) legal && track_seq < seq_t'(SEQ_LAST));
`else
  // The first cycle after reset takes the new layer.
  logic settled;
  always_ff @(posedge clk) settled <= rst_n;

  assume property (@(posedge clk) disable iff (!rst_n) settled |-> layer_stable);
  assume property (@(posedge clk) disable iff (!rst_n) legal && track_seq < seq_t'(SEQ_LAST));
`endif

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
`ifdef FORMAL
  for (genvar n = 0; n < NODES; n++) begin : g_check
    // ONLY CHAIN MEMBERS RECEIVE
    assert property (@(posedge clk) !rst_n || !arrive[n] || from_net[n]);
    assert property (@(posedge clk) !rst_n || !overflow[n]);

    // EVERY CONTRIBUTION EXACTLY ONCE IN ITS CHAIN END'S SUM
    assert property (@(posedge clk) !rst_n || !final_valid[n] || first_ok[n]);
    assert property (@(posedge clk) !rst_n || !final_valid[n] || second_ok[n]);
  end
`else
  // Conditions of the checks that held, for the simulation summary
  localparam int unsigned PROPS = 4;
  int unsigned fired [PROPS];
  int unsigned failed[PROPS];
  int unsigned hits  [PROPS];

  always_comb begin
    for (int k = 0; k < PROPS; k++) hits[k] = 0;
    for (int n = 0; n < NODES; n++) begin
      if (arrive[n]) hits[0]++;
      if (arrive[n] && nearly_full[n]) hits[1]++;
      if (final_valid[n] && final_seq[n] == track_seq && expected[n] != (sum_t'(1) << (FIELD_W * n))) hits[2]++;
      if (final_valid[n] && final_pair[n]) hits[3]++;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < PROPS; k++) begin
      if (rst_n) fired[k] <= fired[k] + hits[k];
    end
  end

  for (genvar n = 0; n < NODES; n++) begin : g_check
    // ONLY CHAIN MEMBERS RECEIVE
    assert property (@(posedge clk) disable iff (!rst_n) arrive[n] |-> from_net[n])
    else failed[0]++;

    assert property (@(posedge clk) disable iff (!rst_n) arrive[n] |-> !overflow[n])
    else failed[1]++;

    // EVERY CONTRIBUTION EXACTLY ONCE IN ITS CHAIN END'S SUM
    assert property (@(posedge clk) disable iff (!rst_n) final_valid[n] |-> first_ok[n])
    else failed[2]++;

    assert property (@(posedge clk) disable iff (!rst_n) final_valid[n] && final_pair[n] |-> second_ok[n])
    else failed[3]++;
  end
`endif

endmodule
