// Delivery proof harness for the psum network on a 2 x 2 mesh.
module cn_pnoc_formal
  import cn_pkg::*;
#(
    parameter bit GLB_PATHS = 1'b1  // configure the psum reader and writer
) (
    input logic clk,
    input logic rst_n,

    // layer, held from the first cycle after reset
    input logic [31:0] table_word,
    input logic [3:0] node_mask,
    input logic [1:0] track_node,  // the tracked word: source node and drain number
    input logic [7:0] track_seq,
    input logic [PSUM_WORD_W-1:0] track_data,
    input logic drain_to_glb,
    input logic psum_in_glb,
    input logic reader_enable,
    input logic writer_enable,
    input logic [31:0] writer_counts,  // writer nest word 1

    // environment, free in every cycle
    input logic tile_request,
    input logic tile_first,
    input logic tile_last,
    input logic [3:0] drain_valid,
    input logic [3:0] drain_pair,  // two words in one transfer
    input logic [3:0][1:0][PSUM_WORD_W-1:0] drain_data,
    input logic [3:0][1:0] glb_grant,  // reader and writer ports
    input logic [3:0] buffer_pop,
    input logic [3:0] psum_in_ready,

    output logic legal
);

  localparam int unsigned MESH_ROWS = 2;
  localparam int unsigned MESH_COLS = 2;
  localparam int unsigned NODES = MESH_ROWS * MESH_COLS;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned OCC_W = 6;
  localparam int unsigned CFG_STEPS = GLB_PATHS ? 7 : 4;
  localparam int unsigned STEP_W = 4;

  typedef logic [COUNT_W-1:0] count_t;

  // Data bits 2 to 0 of every word the tracked node drains mark it as later
  // than, equal to or earlier than the tracked word.
  localparam int unsigned MARK_EARLIER = 0;
  localparam int unsigned MARK_TRACKED = 1;
  localparam int unsigned MARK_LATER = 2;
  localparam int unsigned MARK_BITS = 3;

  // ==========================================================================
  // ROUTING TABLE AND ROUTER SELECTS
  // ==========================================================================
  logic [NODES-1:0] entry_valid;
  logic [NODES-1:0][NODE_ID_W-1:0] entry_source;
  cn_router_sel_t [NODES-1:0] router_sel;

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
      .legal       (legal)
  );

  // ==========================================================================
  // CONFIGURATION SEQUENCE
  // ==========================================================================
  // The reader and writer nests start at row 0 with zero strides, and the
  // reader takes one word per tile. Without GLB_PATHS both stay disabled and
  // the configuration is four cycles shorter.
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
        4'd0: begin
          cfg[n].addr = CFG_ADDR_W'(DW_FLAGS);
          cfg[n].data = {
            4'd0, psum_in_glb, 1'b0, drain_to_glb ? DRAIN_GLB : DRAIN_PPU, 12'd0, node_mask, 8'd0
          };
        end
        4'd1: begin
          cfg[n].addr = CFG_ADDR_W'(DW_ROUTE + PLANE_PSUM);
          cfg[n].data = table_word;
        end
        4'd2: begin
          cfg[n].addr = CFG_ADDR_W'(CFG_ROUTER_BASE + PLANE_PSUM * MAX_NODES + n);
          cfg[n].data = 32'(router_sel[n]);
        end
        4'd3: begin
          cfg[n].addr = CFG_ADDR_W'(DW_PSUM_RD);
          cfg[n].data = {16'd0, reader_enable, 15'd0};
        end
        4'd4: begin
          cfg[n].addr = CFG_ADDR_W'(DW_PSUM_WR);
          cfg[n].data = {16'd0, writer_enable, 15'd0};
        end
        4'd5: begin
          cfg[n].addr = CFG_ADDR_W'(DW_PSUM_WR + 1);
          cfg[n].data = writer_counts;
        end
        default: ;
      endcase
      cfg[n].commit_load = 1'b0;
      cfg[n].commit_compute = rst_n && cfg_step == STEP_W'(CFG_STEPS - 1);
      cfg[n].commit_store = 1'b0;
    end
  end

  // ==========================================================================
  // TILES
  // ==========================================================================
  logic tile_start;
  logic tile_open;
  logic readers_idle;
  logic [NODES-1:0] reader_idle;  // no psum read in flight and no psum-in word waiting
  logic [NODES-1:0] node_done;
  logic [NODES-1:0] node_ended;
  logic [NODES-1:0] node_empty;

  assign tile_start = configured && !tile_open && tile_request;

  // A cluster finishes its tile only after it has taken every psum-in word,
  // so the simulation starts the next tile once each reader is idle. The
  // proofs leave that out, which only adds behaviours, but the bound psum
  // checker then flags a reader restarted with reads in flight.
`ifdef FORMAL
  assign readers_idle = 1'b1;
`else
  assign readers_idle = reader_idle == '1;
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_open  <= 1'b0;
      node_ended <= '0;
    end else if (tile_start) begin
      tile_open  <= 1'b1;
      node_ended <= '0;
    end else if (tile_open) begin
      node_ended <= node_ended | node_done;
      if ((node_ended | node_done) == '1 && readers_idle) tile_open <= 1'b0;
    end
  end

  for (genvar n = 0; n < NODES; n++) begin : g_tile
    assign tile[n].start = tile_start;
    assign tile[n].half = 1'b0;
    assign tile[n].first = tile_first;
    assign tile[n].last = tile_last;
    assign tile[n].abort = 1'b0;
    assign tile[n].watchdog_limit = '0;
    assign tile[n].rank = '0;
    assign node_done[n] = tile[n].done;
    assign node_empty[n] = tile[n].empty;
  end

  // ==========================================================================
  // MESH
  // ==========================================================================
  logic [NODES-1:0][3:0][PSUM_WORD_W-1:0] link_out_data;
  logic [NODES-1:0][3:0] link_out_valid;
  logic [NODES-1:0][3:0][PSUM_WORD_W-1:0] link_in_data;
  logic [NODES-1:0][3:0] link_in_valid;
  logic [NODES-1:0] credit_out;
  logic [MAX_NODES-1:0] credit_wire;

  assign credit_wire = MAX_NODES'(credit_out);

  // Drain and cluster models, by node
  logic [NODES-1:0] drain_ready;
  logic [NODES-1:0] drain_pair_taken;
  logic [NODES-1:0] arrive;
  logic [NODES-1:0][PSUM_WORD_W-1:0] arrive_word;
  logic [NODES-1:0] pop;
  logic [NODES-1:0] glb_busy;  // any GLB port or psum-in request of the node
  logic [NODES-1:0] write_grant;
  logic [NODES-1:0] write_upper;
  logic [NODES-1:0][GLB_ROW_BITS-1:0] write_data;
  count_t drained;
  count_t drained_next;  // number of the second word of a transfer
  logic tracked_drained;  // the tracked word has entered the network stop
  logic [PSUM_WORD_W-1:0] tracked_word;

  assign tracked_word = {track_data[PSUM_WORD_W-1:MARK_BITS], 3'b010};

  // The proofs give every word the payload of the tracked word, which keeps
  // the solver away from data it never checks. Simulation draws them freely.
  logic [NODES-1:0][1:0][PSUM_WORD_W-1:0] payload;

`ifdef FORMAL
  assign payload = {(2 * NODES) {track_data}};
`else
  assign payload = drain_data;
`endif

  function automatic logic [MARK_BITS-1:0] marks(input count_t seq, input count_t tracked);
    return {seq > tracked, seq == tracked, seq < tracked};
  endfunction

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

    // GLB PORTS
    logic [GLB_RD_LATENCY-1:0] read_pipe;

    assign glb_rd.gnt = glb_rd.req && glb_grant[n][0];
    assign glb_rd.rvalid = read_pipe[GLB_RD_LATENCY-1];
    assign glb_rd.rdata = '0;
    assign glb_rd.rerr = 1'b0;
    assign glb_wr.gnt = glb_wr.req && glb_grant[n][1];
    assign glb_wr.rvalid = 1'b0;
    assign glb_wr.rdata = '0;
    assign glb_wr.rerr = 1'b0;
    assign glb_psum.ready = psum_in_ready[n];

    assign glb_busy[n] = glb_rd.req || glb_wr.req || glb_psum.valid;
    assign reader_idle[n] = !glb_rd.req && read_pipe == '0 && !glb_psum.valid;
    assign write_grant[n] = glb_wr.req && glb_wr.gnt;
    assign write_upper[n] = glb_wr.addr[GLB_LOCAL_W-1];
    assign write_data[n] = glb_wr.wdata;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_pipe <= '0;
      end else begin
        read_pipe <= {read_pipe[GLB_RD_LATENCY-2:0], glb_rd.gnt};
      end
    end

    // The harness checks the write port and models the read port.
    /* verilator lint_off UNUSEDSIGNAL */
    logic ports_unused;
    assign ports_unused = glb_rd.we ^ (^glb_rd.addr) ^ (^glb_rd.wdata) ^ (^glb_rd.lane_we) ^ glb_wr.we ^
        (^glb_wr.addr) ^ (^glb_wr.wdata) ^ (^glb_wr.lane_we) ^ glb_psum.valid ^ (^glb_psum.data);
    /* verilator lint_on UNUSEDSIGNAL */

    // CLUSTER DRAIN
    // Words drained before the layer is committed would be dropped, so the
    // drain starts with the layer. An offer not taken is held unchanged.
    logic hold;
    logic hold_pair;
    logic [1:0][PSUM_WORD_W-1:0] hold_data;
    logic offer_pair;
    logic [1:0][PSUM_WORD_W-1:0] offer_data;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        hold <= 1'b0;
      end else begin
        hold <= drain.valid && !drain.ready;
      end
    end

    always_ff @(posedge clk) begin
      hold_pair <= offer_pair;
      hold_data <= offer_data;
    end

    assign offer_pair = hold ? hold_pair : drain_pair[n];

    always_comb begin
      offer_data[0] = {payload[n][0][PSUM_WORD_W-1:MARK_BITS], {MARK_BITS{1'b0}}};
      offer_data[1] = {payload[n][1][PSUM_WORD_W-1:MARK_BITS], {MARK_BITS{1'b0}}};
      if (hold) begin
        offer_data = hold_data;
      end else if (track_node == 2'(n)) begin
        offer_data[0][MARK_BITS-1:0] = marks(drained, track_seq);
        offer_data[1][MARK_BITS-1:0] = marks(drained_next, track_seq);
        if (drained == track_seq) offer_data[0] = tracked_word;
        if (drained_next == track_seq) offer_data[1] = tracked_word;
      end
    end

    assign drain.valid = configured && (hold || drain_valid[n]);
    assign drain.word_valid = {offer_pair, 1'b1};
    assign drain.data = offer_data;
    assign drain_pair_taken[n] = offer_pair;

    assign drain_ready[n] = drain.valid && drain.ready;

    // CLUSTER INPUT BUFFER
    assign arrive[n] = cluster_psum.valid;
    assign arrive_word[n] = cluster_psum.data;
    assign cluster_psum.credit = pop[n];
  end

  // Words drained by the tracked node, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drained <= '0;
    end else if (drain_ready[track_node]) begin
      if (drain_pair_taken[track_node] && drained < count_t'('1) - 1'b1)
        drained <= drained + count_t'(2);
      else if (drained != '1) drained <= drained + 1'b1;
    end
  end

  assign drained_next = (drained == '1) ? drained : drained + 1'b1;
  assign tracked_drained = drained > track_seq;

  // ==========================================================================
  // DESTINATION BUFFERS
  // ==========================================================================
  logic [NODES-1:0][OCC_W-1:0] occupancy;
  logic [NODES-1:0] seen;  // the tracked word has arrived

  always_comb begin
    for (int n = 0; n < NODES; n++) pop[n] = buffer_pop[n] && (occupancy[n] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
      seen <= '0;
    end else begin
      for (int n = 0; n < NODES; n++) begin
        occupancy[n] <= occupancy[n] + OCC_W'(arrive[n]) - OCC_W'(pop[n]);
        if (arrive[n] && arrive_word[n][MARK_TRACKED]) seen[n] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // GLB PSUM WRITES
  // ==========================================================================
  // The mark bits lie in the lower row of a word, which the writer stores
  // first. A tile whose drain goes to the post-processor writes nothing, so a
  // later word may be written although the tracked word never is.
  logic [NODES-1:0] write_lower;
  logic [NODES-1:0] written;  // the lower row of the tracked word is written
  logic [NODES-1:0] upper_due;  // the next upper row is that of the tracked word
  logic [NODES-1:0] later_written;

  always_comb begin
    for (int n = 0; n < NODES; n++) write_lower[n] = write_grant[n] && !write_upper[n];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
      upper_due <= '0;
      later_written <= '0;
    end else begin
      for (int n = 0; n < NODES; n++) begin
        if (write_lower[n] && write_data[n][MARK_LATER]) later_written[n] <= 1'b1;
        if (write_lower[n] && write_data[n][MARK_TRACKED]) begin
          written[n]   <= 1'b1;
          upper_due[n] <= 1'b1;
        end else if (write_grant[n] && write_upper[n]) begin
          upper_due[n] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // EXPECTED WORDS
  // ==========================================================================
  logic [NODES-1:0] is_tracked;
  logic [NODES-1:0] is_earlier;
  logic [NODES-1:0] is_later;
  logic [NODES-1:0] named;  // the table names the tracked node as source of this destination
  logic [NODES-1:0] route_ok;
  logic [NODES-1:0] payload_ok;
  logic [NODES-1:0] buffer_ok;
  logic [NODES-1:0] delivered_ok;
  logic [NODES-1:0] is_source;
  logic [NODES-1:0] write_tracked;
  logic [NODES-1:0] write_earlier;
  logic [NODES-1:0] write_lower_ok;
  logic [NODES-1:0] write_upper_ok;
  logic all_empty;

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      is_tracked[n] = arrive_word[n][MARK_TRACKED];
      is_earlier[n] = arrive_word[n][MARK_EARLIER];
      is_later[n] = arrive_word[n][MARK_LATER];
      named[n] = entry_valid[n] && entry_source[n] == NODE_ID_W'(track_node);
      route_ok[n] = entry_valid[n] && (!is_tracked[n] || named[n]);
      payload_ok[n] = arrive_word[n] == tracked_word;
      buffer_ok[n] = occupancy[n] <= OCC_W'(NOC_BUF_DEPTH);
      delivered_ok[n] = !named[n] || seen[n];
      is_source[n] = 1'b0;
      for (int d = 0; d < NODES; d++) begin
        if (entry_valid[d] && entry_source[d] == NODE_ID_W'(n)) is_source[n] = 1'b1;
      end
      write_tracked[n]  = write_lower[n] && write_data[n][MARK_TRACKED];
      write_earlier[n]  = write_lower[n] && write_data[n][MARK_EARLIER];
      write_lower_ok[n] = write_data[n] == tracked_word[GLB_ROW_BITS-1:0];
      write_upper_ok[n] = write_data[n] == tracked_word[PSUM_WORD_W-1:GLB_ROW_BITS];
    end
  end

  assign all_empty = node_empty == '1;

  // ==========================================================================
  // ASSUMPTIONS
  // ==========================================================================
  logic [31:0] table_hold;
  logic [3:0] mask_hold;
  logic [1:0] track_node_hold;
  count_t track_seq_hold;
  logic [PSUM_WORD_W-1:0] track_data_hold;
  logic [1:0] flags_hold;
  logic [33:0] nest_hold;
  logic layer_stable;

  always_ff @(posedge clk) begin
    table_hold <= table_word;
    mask_hold <= node_mask;
    track_node_hold <= track_node;
    track_seq_hold <= track_seq;
    track_data_hold <= track_data;
    flags_hold <= {psum_in_glb, drain_to_glb};
    nest_hold <= {reader_enable, writer_enable, writer_counts};
  end

  assign layer_stable = table_word == table_hold && node_mask == mask_hold && track_node == track_node_hold &&
      track_seq == track_seq_hold && track_data == track_data_hold && {psum_in_glb, drain_to_glb} == flags_hold &&
      {reader_enable, writer_enable, writer_counts} == nest_hold;

`ifdef FORMAL
  // Reset is applied in the first cycle only.
  logic initial_cycle;
  initial initial_cycle = 1'b1;
  always @(posedge clk) initial_cycle <= 1'b0;
  always_comb assume (rst_n == !initial_cycle);

  assume property (@(posedge clk) initial_cycle || layer_stable);
  assume property (@(posedge clk) legal && track_seq < count_t'('1) - 1'b1);
`else
  // The first cycle after reset takes the new layer.
  logic settled;
  always_ff @(posedge clk) settled <= rst_n;

  assume property (@(posedge clk) disable iff (!rst_n) settled |-> layer_stable);
  assume property (@(posedge clk) disable iff (!rst_n) legal && track_seq < count_t'('1) - 1'b1);
`endif

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
`ifdef FORMAL
  for (genvar n = 0; n < NODES; n++) begin : g_check
    // ROUTE
    assert property (@(posedge clk) !rst_n || !arrive[n] || route_ok[n]);

    // EXACTLY ONCE AND IN ORDER
    assert property (@(posedge clk) !rst_n || !arrive[n] || !is_tracked[n] || !seen[n]);
    assert property (@(posedge clk) !rst_n || !arrive[n] || !is_earlier[n] || !seen[n]);
    assert property (@(posedge clk) !rst_n || !arrive[n] || !is_later[n] || seen[n]);

    // PAYLOAD
    assert property (@(posedge clk) !rst_n || !arrive[n] || !is_tracked[n] || payload_ok[n]);

    // BUFFER DEPTH
    assert property (@(posedge clk) !rst_n || buffer_ok[n]);

    // DELIVERY WHEN EMPTY
    assert property (@(posedge clk) !rst_n || !all_empty || !tracked_drained || delivered_ok[n]);
    assert property (@(posedge clk) !rst_n || !all_empty || occupancy[n] == '0);

    // A PSUM SOURCE LEAVES THE GLB ALONE
    assert property (@(posedge clk) !rst_n || !is_source[n] || !glb_busy[n]);

    // GLB WRITES ONCE, IN ORDER AND INTACT
    assert property (@(posedge clk) !rst_n || !write_tracked[n] || !written[n]);
    assert property (@(posedge clk) !rst_n || !write_earlier[n] || !written[n]);
    assert property (@(posedge clk) !rst_n || !write_tracked[n] || !later_written[n]);
    assert property (@(posedge clk) !rst_n || !write_tracked[n] || write_lower_ok[n]);
    assert property (@(posedge clk) !rst_n || !write_grant[n] || !write_upper[n] || !upper_due[n] || write_upper_ok[n]);
  end
`else
  // Conditions of the checks that held, for the simulation summary
  localparam int unsigned PROPS = 11;
  int unsigned fired [PROPS];
  int unsigned failed[PROPS];
  int unsigned hits  [PROPS];

  always_comb begin
    for (int k = 0; k < PROPS; k++) hits[k] = 0;
    for (int n = 0; n < NODES; n++) begin
      if (arrive[n]) hits[0]++;
      if (arrive[n] && is_tracked[n]) hits[1]++;
      if (arrive[n] && is_earlier[n]) hits[2]++;
      if (arrive[n] && is_later[n]) hits[3]++;
      if (arrive[n] && is_tracked[n]) hits[4]++;
      if (occupancy[n] == OCC_W'(NOC_BUF_DEPTH)) hits[5]++;
      if (all_empty && named[n] && tracked_drained) hits[6]++;
      if (is_source[n] && tile_open) hits[7]++;
      if (write_tracked[n]) hits[8]++;
      if (write_earlier[n] || write_tracked[n]) hits[9]++;
      if (write_grant[n] && write_upper[n] && upper_due[n]) hits[10]++;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < PROPS; k++) begin
      if (rst_n) fired[k] <= fired[k] + hits[k];
    end
  end

  for (genvar n = 0; n < NODES; n++) begin : g_check
    // ROUTE
    assert property (@(posedge clk) disable iff (!rst_n) arrive[n] |-> route_ok[n])
    else failed[0]++;

    // EXACTLY ONCE AND IN ORDER
    assert property (@(posedge clk) disable iff (!rst_n) arrive[n] && is_tracked[n] |-> !seen[n])
    else failed[1]++;

    assert property (@(posedge clk) disable iff (!rst_n) arrive[n] && is_earlier[n] |-> !seen[n])
    else failed[2]++;

    assert property (@(posedge clk) disable iff (!rst_n) arrive[n] && is_later[n] |-> seen[n])
    else failed[3]++;

    // PAYLOAD
    assert property (@(posedge clk) disable iff (!rst_n) arrive[n] && is_tracked[n] |-> payload_ok[n])
    else failed[4]++;

    // BUFFER DEPTH
    assert property (@(posedge clk) disable iff (!rst_n) arrive[n] && !pop[n] |=> buffer_ok[n])
    else failed[5]++;

    // DELIVERY WHEN EMPTY
    assert property (@(posedge clk) disable iff (!rst_n) all_empty |->
        occupancy[n] == '0 && (!tracked_drained || delivered_ok[n]))
    else failed[6]++;

    // A PSUM SOURCE LEAVES THE GLB ALONE
    assert property (@(posedge clk) disable iff (!rst_n) is_source[n] |-> !glb_busy[n])
    else failed[7]++;

    // GLB WRITES ONCE, IN ORDER AND INTACT
    assert property (@(posedge clk) disable iff (!rst_n) write_tracked[n] |-> !written[n] && write_lower_ok[n])
    else failed[8]++;

    assert property (@(posedge clk) disable iff (!rst_n) write_earlier[n] |-> !written[n])
    else failed[9]++;

    assert property (@(posedge clk) disable iff (!rst_n) write_tracked[n] |-> !later_written[n])
    else failed[9]++;

    assert property (@(posedge clk) disable iff (!rst_n) write_grant[n] && write_upper[n] && upper_due[n] |->
        write_upper_ok[n])
    else failed[10]++;
  end
`endif

endmodule
