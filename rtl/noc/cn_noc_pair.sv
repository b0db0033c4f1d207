// Two planes of the weight or input-activation network as seen from one node.
module cn_noc_pair
  import cn_pkg::*;
#(
    parameter int unsigned NODE = 0,
    parameter int unsigned MESH_ROWS = 2,
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned FIRST_PLANE = PLANE_W0
) (
    input logic clk,
    input logic rst_n,

    cn_cfg_if.unit           cfg,
    cn_tile_if.unit          tile,
    cn_glb_port_if.requester glb    [2],
    cn_noc_port_if.net       cluster[2],

    input  cn_noc_word_t [1:0][          3:0] mesh_in_data,
    input  logic         [1:0][          3:0] mesh_in_valid,
    output cn_noc_word_t [1:0][          3:0] mesh_out_data,
    output logic         [1:0][          3:0] mesh_out_valid,
    output logic         [1:0]                credit_out,
    input  logic         [1:0][MAX_NODES-1:0] credit_in,
    output logic                              sent  // a source put a word on the network
);

  localparam int unsigned NODES = MESH_ROWS * MESH_COLS;
  localparam int unsigned PLANES = 2;

  // ==========================================================================
  // CONFIGURATION
  // ==========================================================================
  logic shadow_in_mask;
  logic [PLANES-1:0][31:0] shadow_table;
  logic [PLANES-1:0][SRC_WORDS-1:0][31:0] shadow_src;
  cn_router_sel_t [PLANES-1:0] shadow_sel;
  logic [PLANES-1:0][NODES-1:0] shadow_dest;

  cn_src_cfg_t [PLANES-1:0] src_cfg;
  logic [PLANES-1:0][NODES-1:0] dest;
  logic [PLANES-1:0] source_on;
  cn_router_sel_t [PLANES-1:0] sel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_in_mask <= 1'b0;
      shadow_table <= '0;
      shadow_src <= '0;
      shadow_sel <= '0;
    end else if (cfg.valid) begin
      if (cfg.addr == CFG_ADDR_W'(DW_FLAGS)) shadow_in_mask <= cfg.data[8+NODE];
      for (int p = 0; p < PLANES; p++) begin
        if (cfg.addr == CFG_ADDR_W'(DW_ROUTE + FIRST_PLANE + p)) shadow_table[p] <= cfg.data;
        if (cfg.addr == CFG_ADDR_W'(CFG_ROUTER_BASE + (FIRST_PLANE + p) * MAX_NODES + NODE)) begin
          shadow_sel[p] <= cfg.data[$bits(cn_router_sel_t)-1:0];
        end
        for (int w = 0; w < SRC_WORDS; w++) begin
          if (cfg.addr == CFG_ADDR_W'(DW_SRC + SRC_WORDS * (FIRST_PLANE - PLANE_W0 + p) + w)) begin
            shadow_src[p][w] <= cfg.data;
          end
        end
      end
    end
  end

  for (genvar p = 0; p < PLANES; p++) begin : g_table
    cn_noc_table #(
        .NODE (NODE),
        .NODES(NODES)
    ) u_table (
        .table_word(shadow_table[p]),
        .dest      (shadow_dest[p])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_cfg <= '0;
      dest <= '0;
      source_on <= '0;
      sel <= '0;
    end else if (cfg.commit_compute) begin
      for (int p = 0; p < PLANES; p++) begin
        src_cfg[p] <= decode_src(shadow_src[p]);
        dest[p] <= shadow_dest[p];
        source_on[p] <= shadow_in_mask && (shadow_dest[p] != '0) && shadow_src[p][0][15];
        sel[p] <= shadow_sel[p];
      end
    end
  end

  // ==========================================================================
  // TILE CONTROL
  // ==========================================================================
  logic flush;
  logic [PLANES-1:0] restore;
  logic [PLANES-1:0] source_start;
  logic [PLANES-1:0] finished;
  logic [PLANES-1:0] read_error;
  logic [PLANES-1:0] busy;
  logic [PLANES-1:0] idle;
  logic [PLANES-1:0][NUM_DIRS-1:0] router_valid;
  logic [PLANES-1:0] plane_sent;

  assign source_start = tile.start && !flush ? source_on : '0;

  cn_noc_tile_ctrl #(
      .PARTS(PLANES)
  ) u_tile_ctrl (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (tile.start),
      .abort   (tile.abort),
      .involved(source_on),
      .finished(finished),
      .busy    (|busy),
      .flush   (flush),
      .done    (tile.done)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile.fault <= 1'b0;
    end else begin
      tile.fault <= |read_error;
    end
  end

  assign tile.fault_code = tile.fault ? FAULT_ECC : FAULT_NONE;
  assign tile.empty = (&idle) && (router_valid == '0);
  assign sent = |plane_sent;

  // ==========================================================================
  // PLANES
  // ==========================================================================
  for (genvar p = 0; p < PLANES; p++) begin : g_plane
    logic word_valid;
    cn_noc_word_t word;
    logic [NUM_DIRS-1:0][$bits(cn_noc_word_t)-1:0] out_data;

    assign restore[p] = flush || cfg.commit_compute;

    cn_noc_source #(
        .NODES(NODES)
    ) u_source (
        .clk       (clk),
        .rst_n     (rst_n),
        .src_cfg   (src_cfg[p]),
        .dest      (dest[p]),
        .start     (source_start[p]),
        .half      (tile.half),
        .rank      (tile.rank),
        .flush     (flush),
        .restore   (restore[p]),
        .credit_in (credit_in[p][NODES-1:0]),
        .glb_req   (glb[p].req),
        .glb_addr  (glb[p].addr),
        .glb_gnt   (glb[p].gnt),
        .glb_rvalid(glb[p].rvalid),
        .glb_rdata (glb[p].rdata),
        .glb_rerr  (glb[p].rerr),
        .word_valid(word_valid),
        .word      (word),
        .finished  (finished[p]),
        .read_error(read_error[p]),
        .busy      (busy[p]),
        .idle      (idle[p])
    );

    assign plane_sent[p] = word_valid;
    assign glb[p].we = 1'b0;
    assign glb[p].wdata = '0;
    assign glb[p].lane_we = '0;

    cn_noc_router #(
        .WIDTH($bits(cn_noc_word_t))
    ) u_router (
        .clk        (clk),
        .rst_n      (rst_n),
        .flush      (flush),
        .sel        (sel[p]),
        .in_data    (mesh_in_data[p]),
        .in_valid   (mesh_in_valid[p]),
        .local_data (word),
        .local_valid(word_valid),
        .out_data   (out_data),
        .out_valid  (router_valid[p])
    );

    for (genvar d = 0; d < 4; d++) begin : g_link
      assign mesh_out_data[p][d] = out_data[d];
    end
    assign mesh_out_valid[p] = router_valid[p][3:0];
    assign cluster[p].data   = out_data[DIR_L];
    assign cluster[p].valid  = router_valid[p][DIR_L];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        credit_out[p] <= 1'b0;
      end else begin
        credit_out[p] <= cluster[p].credit;
      end
    end
  end

endmodule
