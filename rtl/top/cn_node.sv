// One mesh node: global-buffer slice, network stops, PE cluster and post-processor.
module cn_node
  import cn_pkg::*;
#(
    parameter int unsigned NODE = 0,
    parameter int unsigned MESH_ROWS = 2,
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned PES = PES_PER_CLUSTER,
    parameter int unsigned IACT_DEPTH = IACT_RF_DEPTH,
    parameter int unsigned WGT_DEPTH = WGT_RF_DEPTH,
    parameter int unsigned PSUM_DEPTH = PSUM_RF_DEPTH,
    parameter int unsigned DRAIN_DEPTH = DRAIN_QUEUE_DEPTH,
    parameter int unsigned PPU_LANE_WORDS = cn_ppu_pkg::OUT_WORDS
) (
    input logic clk,
    input logic rst_n,

    cn_cfg_if.unit        cfg,
    cn_tile_if.unit       tile,
    cn_glb_slice_if.slice glb_fabric,

    // weight and iact mesh links, [plane][direction]
    input  cn_noc_word_t [1:0][3:0] wnoc_in_data,
    input  logic         [1:0][3:0] wnoc_in_valid,
    output cn_noc_word_t [1:0][3:0] wnoc_out_data,
    output logic         [1:0][3:0] wnoc_out_valid,
    input  cn_noc_word_t [1:0][3:0] inoc_in_data,
    input  logic         [1:0][3:0] inoc_in_valid,
    output cn_noc_word_t [1:0][3:0] inoc_out_data,
    output logic         [1:0][3:0] inoc_out_valid,

    // psum mesh links, [direction]
    input  logic [3:0][PSUM_WORD_W-1:0] pnoc_in_data,
    input  logic [3:0]                  pnoc_in_valid,
    output logic [3:0][PSUM_WORD_W-1:0] pnoc_out_data,
    output logic [3:0]                  pnoc_out_valid,

    // credit pulses, [plane] out and [plane][destination] in
    output logic [1:0]                wnoc_credit_out,
    input  logic [1:0][MAX_NODES-1:0] wnoc_credit_in,
    output logic [1:0]                inoc_credit_out,
    input  logic [1:0][MAX_NODES-1:0] inoc_credit_in,
    output logic                      pnoc_credit_out,
    input  logic      [MAX_NODES-1:0] pnoc_credit_in,

    // performance events of the cluster
    output logic perf_step,
    output logic perf_stall_input,
    output logic perf_stall_drain
);

  localparam int unsigned UNIT_WNOC = 0;
  localparam int unsigned UNIT_INOC = 1;
  localparam int unsigned UNIT_PNOC = 2;
  localparam int unsigned UNIT_CLUSTER = 3;
  localparam int unsigned UNIT_PPU = 4;
  localparam int unsigned UNITS = 5;

  // ==========================================================================
  // NODE-LOCAL LINKS
  // ==========================================================================
  cn_glb_port_if glb_port[GLB_COMPUTE_PORTS] ();
  cn_tile_if unit_tile[UNITS] ();
  cn_noc_port_if wgt_port[2] ();
  cn_noc_port_if iact_port[2] ();
  cn_noc_port_if #(.WIDTH(PSUM_WORD_W)) psum_port ();
  cn_psum_in_if glb_psum ();
  cn_drain_if drain_ppu ();
  cn_drain_if drain_pnoc ();

  // ==========================================================================
  // TILE CONTROL FAN-OUT AND COMPLETION
  // ==========================================================================
  logic [UNITS-1:0] unit_done;
  logic [UNITS-1:0] unit_fault;
  logic [UNITS-1:0] unit_empty;
  logic [UNITS-1:0] done_seen;
  logic [UNITS-1:0] done_now;
  cn_fault_e [UNITS-1:0] unit_fault_code;
  cn_fault_e        fault_code_q;
  cn_fault_e        fault_code_next;

  for (genvar u = 0; u < UNITS; u++) begin : g_unit_tile
    assign unit_tile[u].start = tile.start;
    assign unit_tile[u].half = tile.half;
    assign unit_tile[u].first = tile.first;
    assign unit_tile[u].last = tile.last;
    assign unit_tile[u].rank = tile.rank;
    assign unit_tile[u].abort = tile.abort;
    assign unit_tile[u].watchdog_limit = tile.watchdog_limit;
    assign unit_done[u] = unit_tile[u].done;
    assign unit_fault[u] = unit_tile[u].fault;
    assign unit_empty[u] = unit_tile[u].empty;
    assign unit_fault_code[u] = unit_tile[u].fault_code;
  end

  // A unit may finish in the cycle after start, so done pulses are collected
  // until every unit has reported once. An abort drops the record, because
  // every unit reports done again once its flush is over and a done of the
  // aborted tile would otherwise end the flush early.
  assign done_now = done_seen | unit_done;

  always_ff @(posedge clk) begin
    if (!rst_n || tile.start || tile.abort) begin
      done_seen <= '0;
    end else if (&done_now) begin
      done_seen <= '0;
    end else begin
      done_seen <= done_now;
    end
  end

  // FAULT REPORT
  always_comb begin
    fault_code_next = FAULT_NONE;
    for (int u = UNITS - 1; u >= 0; u--) begin
      if (unit_fault[u]) fault_code_next = unit_fault_code[u];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile.done <= 1'b0;
      tile.fault <= 1'b0;
      fault_code_q <= FAULT_NONE;
      tile.empty <= 1'b1;
    end else begin
      tile.done <= !tile.start && !tile.abort && (&done_now);
      tile.fault <= |unit_fault;
      fault_code_q <= fault_code_next;
      tile.empty <= &unit_empty;
    end
  end

  assign tile.fault_code = fault_code_q;

  // TILE OPEN
  // The cluster watchdog counts until the node ends the tile. The cycle in
  // which the last unit reports is left out, so that a watchdog fault never
  // arrives after the node's done.
  logic tile_open;
  logic cluster_tile_open;

  always_ff @(posedge clk) begin
    if (!rst_n || tile.abort) begin
      tile_open <= 1'b0;
    end else if (tile.start) begin
      tile_open <= 1'b1;
    end else if (&done_now) begin
      tile_open <= 1'b0;
    end
  end

  assign cluster_tile_open = tile_open && !(&done_now);

  // NODE PROGRESS
  // Every unit that can hold the tile open reports the words it moves, so
  // that the cluster watchdog sees a pooling pass or a source still sending
  // after the cluster is idle. The grants come late from the GLB arbiter, so
  // the pulse is registered before it reaches the cluster.
  logic wnoc_sent;
  logic inoc_sent;
  logic pnoc_sent;
  logic glb_moved;
  logic node_progress;

  assign glb_moved = (glb_port[GLB_REQ_PSUM_WR].req && glb_port[GLB_REQ_PSUM_WR].gnt) ||
      (glb_port[GLB_REQ_PPU_PARAM].req && glb_port[GLB_REQ_PPU_PARAM].gnt) ||
      (glb_port[GLB_REQ_PPU_OUT].req && glb_port[GLB_REQ_PPU_OUT].gnt);

  always_ff @(posedge clk) begin
    if (!rst_n) node_progress <= 1'b0;
    else node_progress <= wnoc_sent || inoc_sent || pnoc_sent || glb_moved;
  end

  // ==========================================================================
  // GLOBAL-BUFFER SLICE
  // ==========================================================================
  cn_glb #(
      .NODE(NODE)
  ) u_glb (
      .clk   (clk),
      .rst_n (rst_n),
      .fabric(glb_fabric),
      .port  (glb_port)
  );

  // ==========================================================================
  // NETWORKS
  // ==========================================================================
  cn_wnoc #(
      .NODE     (NODE),
      .MESH_ROWS(MESH_ROWS),
      .MESH_COLS(MESH_COLS)
  ) u_wnoc (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .tile          (unit_tile[UNIT_WNOC]),
      .glb           (glb_port[GLB_REQ_WSRC0:GLB_REQ_WSRC1]),
      .cluster       (wgt_port),
      .mesh_in_data  (wnoc_in_data),
      .mesh_in_valid (wnoc_in_valid),
      .mesh_out_data (wnoc_out_data),
      .mesh_out_valid(wnoc_out_valid),
      .credit_out    (wnoc_credit_out),
      .credit_in     (wnoc_credit_in),
      .sent          (wnoc_sent)
  );

  cn_inoc #(
      .NODE     (NODE),
      .MESH_ROWS(MESH_ROWS),
      .MESH_COLS(MESH_COLS)
  ) u_inoc (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .tile          (unit_tile[UNIT_INOC]),
      .glb           (glb_port[GLB_REQ_ISRC0:GLB_REQ_ISRC1]),
      .cluster       (iact_port),
      .mesh_in_data  (inoc_in_data),
      .mesh_in_valid (inoc_in_valid),
      .mesh_out_data (inoc_out_data),
      .mesh_out_valid(inoc_out_valid),
      .credit_out    (inoc_credit_out),
      .credit_in     (inoc_credit_in),
      .sent          (inoc_sent)
  );

  cn_pnoc #(
      .NODE     (NODE),
      .MESH_ROWS(MESH_ROWS),
      .MESH_COLS(MESH_COLS)
  ) u_pnoc (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .tile          (unit_tile[UNIT_PNOC]),
      .glb_rd        (glb_port[GLB_REQ_PSUM_RD]),
      .glb_wr        (glb_port[GLB_REQ_PSUM_WR]),
      .cluster_psum  (psum_port),
      .glb_psum      (glb_psum),
      .drain         (drain_pnoc),
      .mesh_in_data  (pnoc_in_data),
      .mesh_in_valid (pnoc_in_valid),
      .mesh_out_data (pnoc_out_data),
      .mesh_out_valid(pnoc_out_valid),
      .credit_out    (pnoc_credit_out),
      .credit_in     (pnoc_credit_in),
      .sent          (pnoc_sent)
  );

  // ==========================================================================
  // PE CLUSTER AND POST-PROCESSOR
  // ==========================================================================
  cn_cluster #(
      .NODE       (NODE),
      .PES        (PES),
      .IACT_DEPTH (IACT_DEPTH),
      .WGT_DEPTH  (WGT_DEPTH),
      .PSUM_DEPTH (PSUM_DEPTH),
      .DRAIN_DEPTH(DRAIN_DEPTH)
  ) u_cluster (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .tile      (unit_tile[UNIT_CLUSTER]),
      .wgt       (wgt_port),
      .iact      (iact_port),
      .psum_net  (psum_port),
      .glb_psum  (glb_psum),
      .drain_ppu (drain_ppu),
      .drain_pnoc(drain_pnoc),
      .node_tile_open  (cluster_tile_open),
      .node_progress   (node_progress),
      .perf_step       (perf_step),
      .perf_stall_input(perf_stall_input),
      .perf_stall_drain(perf_stall_drain)
  );

  cn_ppu #(
      .NODE      (NODE),
      .LANE_WORDS(PPU_LANE_WORDS)
  ) u_ppu (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .tile      (unit_tile[UNIT_PPU]),
      .drain     (drain_ppu),
      .param_port(glb_port[GLB_REQ_PPU_PARAM]),
      .out_port  (glb_port[GLB_REQ_PPU_OUT])
  );

endmodule
