// Delivery proof harness for the weight or input-activation network on a 2 x 2 mesh.
module cn_noc_formal
  import cn_pkg::*;
#(
    parameter int unsigned NETWORK = 0  // 0 weight planes, 1 iact planes
) (
    input logic clk,
    input logic rst_n,

    // layer, held from the first cycle after reset
    input logic [1:0][31:0] table_word,
    input logic [3:0] node_mask,
    input logic [1:0][31:0] source_word0,
    input logic [1:0][31:0] source_word1,
    input logic [1:0] track_node,  // the tracked word: source node, plane and read number
    input logic track_plane,
    input logic [7:0] track_seq,
    input logic [NOC_WORD_W-1:0] track_data,

    // environment, free in every cycle
    input logic tile_request,
    input logic tile_half,
    input logic [3:0][1:0] glb_grant,
    input logic [3:0][1:0][NOC_WORD_W-1:0] glb_data,
    input logic [3:0][1:0] buffer_pop,

    output logic legal
);

  localparam int unsigned MESH_ROWS = 2;
  localparam int unsigned MESH_COLS = 2;
  localparam int unsigned NODES = MESH_ROWS * MESH_COLS;
  localparam int unsigned PLANES = 2;
  localparam int unsigned FIRST_PLANE = (NETWORK == 0) ? PLANE_W0 : PLANE_I0;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned OCC_W = 6;
  localparam int unsigned DRAIN_CYCLES = MESH_ROWS + MESH_COLS - 1;  // longest route plus the cluster register
  localparam int unsigned CFG_STEPS = 10;
  localparam int unsigned STEP_W = 4;

  typedef logic [COUNT_W-1:0] count_t;

  // Data bits 2 to 0 of every word the tracked source reads on the tracked
  // plane mark it as later than, equal to or earlier than the tracked word.
  localparam int unsigned MARK_EARLIER = 0;
  localparam int unsigned MARK_TRACKED = 1;
  localparam int unsigned MARK_LATER = 2;
  localparam int unsigned MARK_BITS = 3;

  // ==========================================================================
  // ROUTING TABLE AND ROUTER SELECTS
  // ==========================================================================
  logic [PLANES-1:0][NODES-1:0] entry_valid;
  logic [PLANES-1:0][NODES-1:0][NODE_ID_W-1:0] entry_source;
  cn_router_sel_t [PLANES-1:0][NODES-1:0] router_sel;
  logic [PLANES-1:0] plane_legal;

  for (genvar p = 0; p < PLANES; p++) begin : g_route
    cn_noc_formal_route #(
        .MESH_ROWS(MESH_ROWS),
        .MESH_COLS(MESH_COLS)
    ) u_route (
        .table_word  (table_word[p]),
        .node_mask   (node_mask),
        .entry_valid (entry_valid[p]),
        .entry_source(entry_source[p]),
        .router_sel  (router_sel[p]),
        .legal       (plane_legal[p])
    );
  end

  assign legal = plane_legal == '1;

  // ==========================================================================
  // CONFIGURATION SEQUENCE
  // ==========================================================================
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

  localparam int unsigned SOURCE_BASE = DW_SRC + SRC_WORDS * (FIRST_PLANE - PLANE_W0);
  localparam int unsigned SELECT_BASE = CFG_ROUTER_BASE + FIRST_PLANE * MAX_NODES;

  for (genvar n = 0; n < NODES; n++) begin : g_cfg
    always_comb begin
      cfg[n].valid = rst_n && cfg_step < STEP_W'(CFG_STEPS - 1);
      cfg[n].addr  = '0;
      cfg[n].data  = '0;
      case (cfg_step)
        4'd0: begin
          cfg[n].addr = CFG_ADDR_W'(DW_FLAGS);
          cfg[n].data = {16'd0, 4'd0, node_mask, 8'd0};
        end
        4'd1: begin
          cfg[n].addr = CFG_ADDR_W'(DW_ROUTE + FIRST_PLANE);
          cfg[n].data = table_word[0];
        end
        4'd2: begin
          cfg[n].addr = CFG_ADDR_W'(DW_ROUTE + FIRST_PLANE + 1);
          cfg[n].data = table_word[1];
        end
        4'd3: begin
          cfg[n].addr = CFG_ADDR_W'(SOURCE_BASE);
          cfg[n].data = source_word0[0];
        end
        4'd4: begin
          cfg[n].addr = CFG_ADDR_W'(SOURCE_BASE + 1);
          cfg[n].data = source_word1[0];
        end
        4'd5: begin
          cfg[n].addr = CFG_ADDR_W'(SOURCE_BASE + SRC_WORDS);
          cfg[n].data = source_word0[1];
        end
        4'd6: begin
          cfg[n].addr = CFG_ADDR_W'(SOURCE_BASE + SRC_WORDS + 1);
          cfg[n].data = source_word1[1];
        end
        4'd7: begin
          cfg[n].addr = CFG_ADDR_W'(SELECT_BASE + n);
          cfg[n].data = 32'(router_sel[0][n]);
        end
        4'd8: begin
          cfg[n].addr = CFG_ADDR_W'(SELECT_BASE + MAX_NODES + n);
          cfg[n].data = 32'(router_sel[1][n]);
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
  // A tile starts on request once the layer is committed and every node has
  // ended the previous tile.
  logic tile_start;
  logic tile_open;
  logic [NODES-1:0] node_done;
  logic [NODES-1:0] node_ended;
  logic [NODES-1:0] node_empty;

  assign tile_start = configured && !tile_open && tile_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_open  <= 1'b0;
      node_ended <= '0;
    end else if (tile_start) begin
      tile_open  <= 1'b1;
      node_ended <= '0;
    end else if (tile_open) begin
      node_ended <= node_ended | node_done;
      if ((node_ended | node_done) == '1) tile_open <= 1'b0;
    end
  end

  for (genvar n = 0; n < NODES; n++) begin : g_tile
    assign tile[n].start = tile_start;
    assign tile[n].half = tile_half;
    assign tile[n].first = 1'b1;
    assign tile[n].last = 1'b1;
    assign tile[n].abort = 1'b0;
    assign tile[n].watchdog_limit = '0;
    assign tile[n].rank = '0;
    assign node_done[n] = tile[n].done;
    assign node_empty[n] = tile[n].empty;
  end

  // ==========================================================================
  // MESH
  // ==========================================================================
  // The proofs give every word the payload of the tracked word, which keeps
  // the solver away from data it never checks. Simulation draws them freely.
  logic [NODES-1:0][PLANES-1:0][NOC_WORD_W-1:0] payload;

`ifdef FORMAL
  assign payload = {(NODES * PLANES) {track_data}};
`else
  assign payload = glb_data;
`endif

  cn_noc_word_t [NODES-1:0][PLANES-1:0][3:0] link_out_data;
  logic [NODES-1:0][PLANES-1:0][3:0] link_out_valid;
  cn_noc_word_t [NODES-1:0][PLANES-1:0][3:0] link_in_data;
  logic [NODES-1:0][PLANES-1:0][3:0] link_in_valid;
  logic [NODES-1:0][PLANES-1:0] credit_out;
  logic [PLANES-1:0][MAX_NODES-1:0] credit_wire;

  always_comb begin
    credit_wire = '0;
    for (int p = 0; p < PLANES; p++) begin
      for (int n = 0; n < NODES; n++) credit_wire[p][n] = credit_out[n][p];
    end
  end

  // GLB and cluster models, by node and plane
  logic [NODES-1:0][PLANES-1:0] glb_rvalid;
  logic [NODES-1:0][PLANES-1:0] arrive;
  cn_noc_word_t [NODES-1:0][PLANES-1:0] arrive_word;
  logic [NODES-1:0][PLANES-1:0] pop;
  count_t returned;
  logic tracked_read;  // the tracked word has left the GLB
  logic [NOC_WORD_W-1:0] tracked_word;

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

    cn_glb_port_if glb[PLANES] ();
    cn_noc_port_if cluster[PLANES] ();

    // NEIGHBOUR LINKS
    for (genvar p = 0; p < PLANES; p++) begin : g_link
      assign link_in_data[n][p][DIR_N]  = HAS_N ? link_out_data[NODE_N][p][DIR_S] : '0;
      assign link_in_valid[n][p][DIR_N] = HAS_N ? link_out_valid[NODE_N][p][DIR_S] : 1'b0;
      assign link_in_data[n][p][DIR_S]  = HAS_S ? link_out_data[NODE_S][p][DIR_N] : '0;
      assign link_in_valid[n][p][DIR_S] = HAS_S ? link_out_valid[NODE_S][p][DIR_N] : 1'b0;
      assign link_in_data[n][p][DIR_E]  = HAS_E ? link_out_data[NODE_E][p][DIR_W] : '0;
      assign link_in_valid[n][p][DIR_E] = HAS_E ? link_out_valid[NODE_E][p][DIR_W] : 1'b0;
      assign link_in_data[n][p][DIR_W]  = HAS_W ? link_out_data[NODE_W][p][DIR_E] : '0;
      assign link_in_valid[n][p][DIR_W] = HAS_W ? link_out_valid[NODE_W][p][DIR_E] : 1'b0;
    end

    // NETWORK STOP
    if (NETWORK == 0) begin : g_weight
      cn_wnoc #(
          .NODE     (n),
          .MESH_ROWS(MESH_ROWS),
          .MESH_COLS(MESH_COLS)
      ) u_stop (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg           (cfg[n]),
          .tile          (tile[n]),
          .glb           (glb),
          .cluster       (cluster),
          .mesh_in_data  (link_in_data[n]),
          .mesh_in_valid (link_in_valid[n]),
          .mesh_out_data (link_out_data[n]),
          .mesh_out_valid(link_out_valid[n]),
          .credit_out    (credit_out[n]),
          .credit_in     (credit_wire)
      );
    end else begin : g_iact
      cn_inoc #(
          .NODE     (n),
          .MESH_ROWS(MESH_ROWS),
          .MESH_COLS(MESH_COLS)
      ) u_stop (
          .clk           (clk),
          .rst_n         (rst_n),
          .cfg           (cfg[n]),
          .tile          (tile[n]),
          .glb           (glb),
          .cluster       (cluster),
          .mesh_in_data  (link_in_data[n]),
          .mesh_in_valid (link_in_valid[n]),
          .mesh_out_data (link_out_data[n]),
          .mesh_out_valid(link_out_valid[n]),
          .credit_out    (credit_out[n]),
          .credit_in     (credit_wire)
      );
    end

    for (genvar p = 0; p < PLANES; p++) begin : g_plane
      // GLB READ PORT
      // Read data returns GLB_RD_LATENCY cycles after the grant.
      logic [GLB_RD_LATENCY-1:0] read_pipe;
      logic granted;
      logic tracked_port;

      assign granted = glb[p].req && glb_grant[n][p];
      assign tracked_port = track_node == 2'(n) && track_plane == 1'(p);
      assign glb[p].gnt = granted;
      assign glb_rvalid[n][p] = read_pipe[GLB_RD_LATENCY-1];
      assign glb[p].rvalid = glb_rvalid[n][p];
      assign glb[p].rerr = 1'b0;

      always_comb begin
        glb[p].rdata = {payload[n][p][NOC_WORD_W-1:MARK_BITS], {MARK_BITS{1'b0}}};
        if (tracked_port) begin
          if (returned == track_seq) begin
            glb[p].rdata = tracked_word;
          end else begin
            glb[p].rdata[MARK_EARLIER] = returned < track_seq;
            glb[p].rdata[MARK_LATER]   = returned > track_seq;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          read_pipe <= '0;
        end else begin
          read_pipe <= {read_pipe[GLB_RD_LATENCY-2:0], granted};
        end
      end

      // Reads carry no write data.
      /* verilator lint_off UNUSEDSIGNAL */
      logic write_unused;
      assign write_unused = glb[p].we ^ (^glb[p].addr) ^ (^glb[p].wdata) ^ (^glb[p].lane_we);
      /* verilator lint_on UNUSEDSIGNAL */

      // CLUSTER INPUT BUFFER
      assign arrive[n][p] = cluster[p].valid;
      assign arrive_word[n][p] = cluster[p].data;
      assign cluster[p].credit = pop[n][p];
    end
  end

  // Returns of the tracked source and plane, saturating
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned <= '0;
    end else if (glb_rvalid[track_node][track_plane] && returned != '1) begin
      returned <= returned + 1'b1;
    end
  end

  assign tracked_read = returned > track_seq;

  // ==========================================================================
  // DESTINATION BUFFERS
  // ==========================================================================
  logic [NODES-1:0][PLANES-1:0][OCC_W-1:0] occupancy;
  logic [NODES-1:0][PLANES-1:0] seen;  // the tracked word has arrived

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < PLANES; p++) pop[n][p] = buffer_pop[n][p] && (occupancy[n][p] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
      seen <= '0;
    end else begin
      for (int n = 0; n < NODES; n++) begin
        for (int p = 0; p < PLANES; p++) begin
          occupancy[n][p] <= occupancy[n][p] + OCC_W'(arrive[n][p]) - OCC_W'(pop[n][p]);
          if (arrive[n][p] && arrive_word[n][p].data[MARK_TRACKED]) seen[n][p] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // EXPECTED WORDS
  // ==========================================================================
  logic [NODES-1:0][PLANES-1:0] is_tracked;
  logic [NODES-1:0][PLANES-1:0] is_earlier;
  logic [NODES-1:0][PLANES-1:0] is_later;
  logic [NODES-1:0][PLANES-1:0] named;  // the table names the tracked source for this destination
  logic [NODES-1:0][PLANES-1:0] route_ok;
  logic [NODES-1:0][PLANES-1:0] payload_ok;
  logic [NODES-1:0][PLANES-1:0] tag_ok;
  logic [NODES-1:0][PLANES-1:0] buffer_ok;
  logic [NODES-1:0][PLANES-1:0] delivered_ok;
  cn_tag_t [PLANES-1:0] tag_entry0;
  cn_tag_t [PLANES-1:0] tag_entry1;

  assign tracked_word = {track_data[NOC_WORD_W-1:MARK_BITS], 3'b010};

  // Tag steps are left at zero, so every word of a source carries its base tags.
  always_comb begin
    for (int p = 0; p < PLANES; p++) begin
      tag_entry0[p].row = source_word0[p][19:16];
      tag_entry0[p].col = source_word0[p][23:20];
      tag_entry1[p].row = source_word0[p][19:16] + source_word0[p][27:24];
      tag_entry1[p].col = source_word0[p][23:20] + source_word0[p][31:28];
    end
  end

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < PLANES; p++) begin
        is_tracked[n][p] = arrive_word[n][p].data[MARK_TRACKED];
        is_earlier[n][p] = arrive_word[n][p].data[MARK_EARLIER];
        is_later[n][p] = arrive_word[n][p].data[MARK_LATER];
        named[n][p] = track_plane == 1'(p) && entry_valid[p][n] && entry_source[p][n] == NODE_ID_W'(track_node);
        route_ok[n][p] = entry_valid[p][n] && (!is_tracked[n][p] || named[n][p]);
        payload_ok[n][p] = arrive_word[n][p].data == tracked_word;
        tag_ok[n][p] = arrive_word[n][p].tag[0] == tag_entry0[p] && arrive_word[n][p].tag[1] == tag_entry1[p];
        buffer_ok[n][p] = occupancy[n][p] <= OCC_W'(NOC_BUF_DEPTH);
        delivered_ok[n][p] = !named[n][p] || seen[n][p];
      end
    end
  end

  // The tracked word must have reached every destination DRAIN_CYCLES after
  // its source reports the end of the tile in which it was read.
  logic [DRAIN_CYCLES-1:0] done_delay;
  logic track_done;
  logic all_empty;

  assign track_done = node_done[track_node];
  assign all_empty  = node_empty == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_delay <= '0;
    end else begin
      done_delay <= {done_delay[DRAIN_CYCLES-2:0], track_done};
    end
  end

  // ==========================================================================
  // ASSUMPTIONS
  // ==========================================================================
  logic [1:0][31:0] table_hold;
  logic [3:0] mask_hold;
  logic [1:0][31:0] word0_hold;
  logic [1:0][31:0] word1_hold;
  logic [1:0] track_node_hold;
  logic track_plane_hold;
  count_t track_seq_hold;
  logic [NOC_WORD_W-1:0] track_data_hold;
  logic layer_stable;

  always_ff @(posedge clk) begin
    table_hold <= table_word;
    mask_hold <= node_mask;
    word0_hold <= source_word0;
    word1_hold <= source_word1;
    track_node_hold <= track_node;
    track_plane_hold <= track_plane;
    track_seq_hold <= track_seq;
    track_data_hold <= track_data;
  end

  assign layer_stable = table_word == table_hold && node_mask == mask_hold && source_word0 == word0_hold &&
      source_word1 == word1_hold && track_node == track_node_hold && track_plane == track_plane_hold &&
      track_seq == track_seq_hold && track_data == track_data_hold;

`ifdef FORMAL
  // Reset is applied in the first cycle only.
  logic initial_cycle;
  initial initial_cycle = 1'b1;
  always @(posedge clk) initial_cycle <= 1'b0;
  always_comb assume (rst_n == !initial_cycle);

  assume property (@(posedge clk) initial_cycle || layer_stable);
  assume property (@(posedge clk) legal && track_seq != '1);
`else
  // The first cycle after reset takes the new layer.
  logic settled;
  always_ff @(posedge clk) settled <= rst_n;

  assume property (@(posedge clk) disable iff (!rst_n) settled |-> layer_stable);
  assume property (@(posedge clk) disable iff (!rst_n) legal && track_seq != '1);
`endif

  // ==========================================================================
  // PROPERTIES
  // ==========================================================================
`ifdef FORMAL
  logic read_at_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_at_done <= 1'b0;
    end else if (track_done) begin
      read_at_done <= tracked_read;
    end
  end

  for (genvar n = 0; n < NODES; n++) begin : g_check
    for (genvar p = 0; p < PLANES; p++) begin : g_plane
      // ROUTE
      assert property (@(posedge clk) !rst_n || !arrive[n][p] || route_ok[n][p]);

      // EXACTLY ONCE AND IN ORDER
      assert property (@(posedge clk) !rst_n || !arrive[n][p] || !is_tracked[n][p] || !seen[n][p]);
      assert property (@(posedge clk) !rst_n || !arrive[n][p] || !is_earlier[n][p] || !seen[n][p]);
      assert property (@(posedge clk) !rst_n || !arrive[n][p] || !is_later[n][p] || seen[n][p]);

      // PAYLOAD AND TAGS
      assert property (@(posedge clk) !rst_n || !arrive[n][p] || !is_tracked[n][p] || payload_ok[n][p]);
      assert property (@(posedge clk) !rst_n || !arrive[n][p] || tag_ok[n][p]);

      // BUFFER DEPTH
      assert property (@(posedge clk) !rst_n || buffer_ok[n][p]);

      // DELIVERY AT TILE END
      assert property (@(posedge clk) !rst_n || !done_delay[DRAIN_CYCLES-1] || !read_at_done || delivered_ok[n][p]);
      assert property (@(posedge clk) !rst_n || !all_empty || !tracked_read || delivered_ok[n][p]);
      assert property (@(posedge clk) !rst_n || !all_empty || occupancy[n][p] == '0);
    end
  end
`else
  // Conditions of the checks that held, for the simulation summary
  localparam int unsigned PROPS = 9;
  int unsigned fired [PROPS];
  int unsigned failed[PROPS];
  int unsigned hits  [PROPS];

  always_comb begin
    for (int k = 0; k < PROPS; k++) hits[k] = 0;
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < PLANES; p++) begin
        if (arrive[n][p]) hits[0]++;
        if (arrive[n][p] && is_tracked[n][p]) hits[1]++;
        if (arrive[n][p] && is_earlier[n][p]) hits[2]++;
        if (arrive[n][p] && is_later[n][p]) hits[3]++;
        if (arrive[n][p] && is_tracked[n][p]) hits[4]++;
        if (arrive[n][p]) hits[5]++;
        if (occupancy[n][p] == OCC_W'(NOC_BUF_DEPTH)) hits[6]++;
        if (done_delay[DRAIN_CYCLES-1] && named[n][p] && tracked_read) hits[7]++;
        if (all_empty) hits[8]++;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < PROPS; k++) begin
      if (rst_n) fired[k] <= fired[k] + hits[k];
    end
  end

  for (genvar n = 0; n < NODES; n++) begin : g_check
    for (genvar p = 0; p < PLANES; p++) begin : g_plane
      // ROUTE
      assert property (@(posedge clk) disable iff (!rst_n) arrive[n][p] |-> route_ok[n][p])
      else failed[0]++;

      // EXACTLY ONCE AND IN ORDER
      assert property (@(posedge clk) disable iff (!rst_n) arrive[n][p] && is_tracked[n][p] |-> !seen[n][p])
      else failed[1]++;

      assert property (@(posedge clk) disable iff (!rst_n) arrive[n][p] && is_earlier[n][p] |-> !seen[n][p])
      else failed[2]++;

      assert property (@(posedge clk) disable iff (!rst_n) arrive[n][p] && is_later[n][p] |-> seen[n][p])
      else failed[3]++;

      // PAYLOAD AND TAGS
      assert property (@(posedge clk) disable iff (!rst_n) arrive[n][p] && is_tracked[n][p] |-> payload_ok[n][p])
      else failed[4]++;

      assert property (@(posedge clk) disable iff (!rst_n) arrive[n][p] |-> tag_ok[n][p])
      else failed[5]++;

      // BUFFER DEPTH
      assert property (@(posedge clk) disable iff (!rst_n) arrive[n][p] && !pop[n][p] |=> buffer_ok[n][p])
      else failed[6]++;

      // DELIVERY AT TILE END
      assert property (@(posedge clk) disable iff (!rst_n) track_done && tracked_read |->
          ##DRAIN_CYCLES delivered_ok[n][p])
      else failed[7]++;

      assert property (@(posedge clk) disable iff (!rst_n) all_empty |->
          occupancy[n][p] == '0 && (!tracked_read || delivered_ok[n][p]))
      else failed[8]++;
    end
  end
`endif

endmodule
