// Mesh of network stops with GLB, cluster buffer and drain models, and the delivery checks.
`include "cn_stop_on_fail.svh"

module tb_noc_mesh
  import cn_pkg::*;
#(
    parameter int unsigned ROWS   = 2,
    parameter int unsigned COLS   = 4,
    parameter int unsigned ENV_ID = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    output int   passed,
    output int   failed,
    output logic finished
);

  localparam int unsigned NODES = ROWS * COLS;
  localparam int unsigned NOC_PLANES = 4;  // weight 0, weight 1, iact 0, iact 1
  localparam int unsigned PLANES = NOC_PLANES + 1;  // plus psum
  localparam int unsigned UNITS = 3;  // wnoc, inoc, pnoc
  localparam int unsigned PORTS = 6;  // GLB requesters 0 to 5
  localparam int unsigned WORD_W = $bits(cn_noc_word_t);
  localparam int unsigned TIMEOUT = 20000;
  localparam int unsigned FLUSH_CYCLES = NOC_BUF_DEPTH + 8;  // abort flush window of the tile control

  typedef logic [PSUM_WORD_W-1:0] wide_t;

  // ==========================================================================
  // CHECK COUNTERS
  // ==========================================================================
  longint cycle;
  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("[%0dx%0d] FAIL %s (cycle %0d)", ROWS, COLS, what, cycle);
      `CN_STOP_ON_FAIL(passed, failed)
    end
  endtask


  // ==========================================================================
  // DUT SIDE SIGNALS
  // ==========================================================================
  cn_cfg_if cfg ();

  logic tile_start;
  logic tile_half;
  logic tile_first;
  logic tile_last;
  logic [7:0] tile_rank;
  logic tile_abort;
  logic [NODES-1:0][UNITS-1:0] tile_done;
  logic [NODES-1:0][UNITS-1:0] tile_fault;
  cn_fault_e tile_code[NODES][UNITS];
  logic [NODES-1:0][UNITS-1:0] tile_empty;

  logic [NODES-1:0][PORTS-1:0] glb_req;
  logic [NODES-1:0][PORTS-1:0] glb_gnt;
  logic [NODES-1:0][PORTS-1:0] glb_we;
  logic [NODES-1:0][PORTS-1:0][GLB_LOCAL_W-1:0] glb_addr;
  logic [NODES-1:0][PORTS-1:0][GLB_ROW_BITS-1:0] glb_wdata;
  logic [NODES-1:0][PORTS-1:0][GLB_LANES-1:0] glb_lane_we;
  logic [NODES-1:0][PORTS-1:0] glb_rvalid;
  logic [NODES-1:0][PORTS-1:0][GLB_ROW_BITS-1:0] glb_rdata;
  logic [NODES-1:0][PORTS-1:0] glb_rerr;

  logic [NODES-1:0][PLANES-1:0] clu_valid;
  wide_t clu_data[NODES][PLANES];
  logic [NODES-1:0][PLANES-1:0] clu_credit;

  logic [NODES-1:0] drain_valid;
  logic [NODES-1:0] drain_ready;
  logic [NODES-1:0][1:0] drain_word_valid;
  logic [NODES-1:0][1:0][PSUM_WORD_W-1:0] drain_data;

  logic [NODES-1:0] gp_valid;
  logic [NODES-1:0] gp_ready;
  logic [NODES-1:0][PSUM_WORD_W-1:0] gp_data;

  // mesh links, [node][plane][direction]
  cn_noc_word_t [NODES-1:0][1:0][3:0] w_out_data, w_in_data, i_out_data, i_in_data;
  logic [NODES-1:0][1:0][3:0] w_out_valid, w_in_valid, i_out_valid, i_in_valid;
  logic [NODES-1:0][3:0][PSUM_WORD_W-1:0] p_out_data, p_in_data;
  logic [NODES-1:0][3:0] p_out_valid, p_in_valid;
  logic [NODES-1:0][1:0] w_credit_out, i_credit_out;
  logic [NODES-1:0] p_credit_out;
  logic [1:0][MAX_NODES-1:0] w_credit, i_credit;
  logic [MAX_NODES-1:0] p_credit;

  always_comb begin
    w_credit = '0;
    i_credit = '0;
    p_credit = '0;
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < 2; p++) begin
        w_credit[p][n] = w_credit_out[n][p];
        i_credit[p][n] = i_credit_out[n][p];
      end
      p_credit[n] = p_credit_out[n];
    end
  end

  // ==========================================================================
  // NODES
  // ==========================================================================
  for (genvar n = 0; n < NODES; n++) begin : g_node
    localparam int unsigned ROW = n / COLS;
    localparam int unsigned COL = n % COLS;
    localparam bit HAS_N = ROW > 0;
    localparam bit HAS_S = ROW + 1 < ROWS;
    localparam bit HAS_E = COL + 1 < COLS;
    localparam bit HAS_W = COL > 0;
    localparam int unsigned NODE_N = HAS_N ? n - COLS : n;
    localparam int unsigned NODE_S = HAS_S ? n + COLS : n;
    localparam int unsigned NODE_E = HAS_E ? n + 1 : n;
    localparam int unsigned NODE_W = HAS_W ? n - 1 : n;

    cn_tile_if tile[UNITS] ();
    cn_glb_port_if glb_port[PORTS] ();
    cn_noc_port_if wgt_port[2] ();
    cn_noc_port_if iact_port[2] ();
    cn_noc_port_if #(.WIDTH(PSUM_WORD_W)) psum_port ();
    cn_psum_in_if glb_psum ();
    cn_drain_if drain ();

    for (genvar u = 0; u < UNITS; u++) begin : g_tile
      assign tile[u].start = tile_start;
      assign tile[u].half = tile_half;
      assign tile[u].first = tile_first;
      assign tile[u].last = tile_last;
      assign tile[u].rank = tile_rank;
      assign tile[u].abort = tile_abort;
      assign tile[u].watchdog_limit = '0;
      assign tile_done[n][u] = tile[u].done;
      assign tile_fault[n][u] = tile[u].fault;
      assign tile_code[n][u] = tile[u].fault_code;
      assign tile_empty[n][u] = tile[u].empty;
    end

    for (genvar k = 0; k < PORTS; k++) begin : g_port
      assign glb_req[n][k] = glb_port[k].req;
      assign glb_we[n][k] = glb_port[k].we;
      assign glb_addr[n][k] = glb_port[k].addr;
      assign glb_wdata[n][k] = glb_port[k].wdata;
      assign glb_lane_we[n][k] = glb_port[k].lane_we;
      assign glb_port[k].gnt = glb_gnt[n][k];
      assign glb_port[k].rvalid = glb_rvalid[n][k];
      assign glb_port[k].rdata = glb_rdata[n][k];
      assign glb_port[k].rerr = glb_rerr[n][k];
    end

    for (genvar p = 0; p < 2; p++) begin : g_cluster
      assign clu_valid[n][p] = wgt_port[p].valid;
      assign clu_data[n][p] = wide_t'(wgt_port[p].data);
      assign wgt_port[p].credit = clu_credit[n][p];
      assign clu_valid[n][2+p] = iact_port[p].valid;
      assign clu_data[n][2+p] = wide_t'(iact_port[p].data);
      assign iact_port[p].credit = clu_credit[n][2+p];
    end
    assign clu_valid[n][PLANE_PSUM] = psum_port.valid;
    assign clu_data[n][PLANE_PSUM] = psum_port.data;
    assign psum_port.credit = clu_credit[n][PLANE_PSUM];

    assign drain.valid = drain_valid[n];
    assign drain.word_valid = drain_word_valid[n];
    assign drain.data = drain_data[n];
    assign drain_ready[n] = drain.ready;
    assign gp_valid[n] = glb_psum.valid;
    assign gp_data[n] = glb_psum.data;
    assign glb_psum.ready = gp_ready[n];

    // MESH LINKS
    for (genvar p = 0; p < 2; p++) begin : g_link
      assign w_in_data[n][p][DIR_N]  = HAS_N ? w_out_data[NODE_N][p][DIR_S] : '0;
      assign w_in_valid[n][p][DIR_N] = HAS_N ? w_out_valid[NODE_N][p][DIR_S] : 1'b0;
      assign w_in_data[n][p][DIR_S]  = HAS_S ? w_out_data[NODE_S][p][DIR_N] : '0;
      assign w_in_valid[n][p][DIR_S] = HAS_S ? w_out_valid[NODE_S][p][DIR_N] : 1'b0;
      assign w_in_data[n][p][DIR_E]  = HAS_E ? w_out_data[NODE_E][p][DIR_W] : '0;
      assign w_in_valid[n][p][DIR_E] = HAS_E ? w_out_valid[NODE_E][p][DIR_W] : 1'b0;
      assign w_in_data[n][p][DIR_W]  = HAS_W ? w_out_data[NODE_W][p][DIR_E] : '0;
      assign w_in_valid[n][p][DIR_W] = HAS_W ? w_out_valid[NODE_W][p][DIR_E] : 1'b0;
      assign i_in_data[n][p][DIR_N]  = HAS_N ? i_out_data[NODE_N][p][DIR_S] : '0;
      assign i_in_valid[n][p][DIR_N] = HAS_N ? i_out_valid[NODE_N][p][DIR_S] : 1'b0;
      assign i_in_data[n][p][DIR_S]  = HAS_S ? i_out_data[NODE_S][p][DIR_N] : '0;
      assign i_in_valid[n][p][DIR_S] = HAS_S ? i_out_valid[NODE_S][p][DIR_N] : 1'b0;
      assign i_in_data[n][p][DIR_E]  = HAS_E ? i_out_data[NODE_E][p][DIR_W] : '0;
      assign i_in_valid[n][p][DIR_E] = HAS_E ? i_out_valid[NODE_E][p][DIR_W] : 1'b0;
      assign i_in_data[n][p][DIR_W]  = HAS_W ? i_out_data[NODE_W][p][DIR_E] : '0;
      assign i_in_valid[n][p][DIR_W] = HAS_W ? i_out_valid[NODE_W][p][DIR_E] : 1'b0;
    end
    assign p_in_data[n][DIR_N]  = HAS_N ? p_out_data[NODE_N][DIR_S] : '0;
    assign p_in_valid[n][DIR_N] = HAS_N ? p_out_valid[NODE_N][DIR_S] : 1'b0;
    assign p_in_data[n][DIR_S]  = HAS_S ? p_out_data[NODE_S][DIR_N] : '0;
    assign p_in_valid[n][DIR_S] = HAS_S ? p_out_valid[NODE_S][DIR_N] : 1'b0;
    assign p_in_data[n][DIR_E]  = HAS_E ? p_out_data[NODE_E][DIR_W] : '0;
    assign p_in_valid[n][DIR_E] = HAS_E ? p_out_valid[NODE_E][DIR_W] : 1'b0;
    assign p_in_data[n][DIR_W]  = HAS_W ? p_out_data[NODE_W][DIR_E] : '0;
    assign p_in_valid[n][DIR_W] = HAS_W ? p_out_valid[NODE_W][DIR_E] : 1'b0;

    cn_wnoc #(
        .NODE     (n),
        .MESH_ROWS(ROWS),
        .MESH_COLS(COLS)
    ) u_wnoc (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg           (cfg),
        .tile          (tile[0]),
        .glb           (glb_port[GLB_REQ_WSRC0:GLB_REQ_WSRC1]),
        .cluster       (wgt_port),
        .mesh_in_data  (w_in_data[n]),
        .mesh_in_valid (w_in_valid[n]),
        .mesh_out_data (w_out_data[n]),
        .mesh_out_valid(w_out_valid[n]),
        .credit_out    (w_credit_out[n]),
        .credit_in     (w_credit),
        .sent          (unit_sent[n][0])
    );

    cn_inoc #(
        .NODE     (n),
        .MESH_ROWS(ROWS),
        .MESH_COLS(COLS)
    ) u_inoc (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg           (cfg),
        .tile          (tile[1]),
        .glb           (glb_port[GLB_REQ_ISRC0:GLB_REQ_ISRC1]),
        .cluster       (iact_port),
        .mesh_in_data  (i_in_data[n]),
        .mesh_in_valid (i_in_valid[n]),
        .mesh_out_data (i_out_data[n]),
        .mesh_out_valid(i_out_valid[n]),
        .credit_out    (i_credit_out[n]),
        .credit_in     (i_credit),
        .sent          (unit_sent[n][1])
    );

    cn_pnoc #(
        .NODE     (n),
        .MESH_ROWS(ROWS),
        .MESH_COLS(COLS)
    ) u_pnoc (
        .clk           (clk),
        .rst_n         (rst_n),
        .cfg           (cfg),
        .tile          (tile[2]),
        .glb_rd        (glb_port[GLB_REQ_PSUM_RD]),
        .glb_wr        (glb_port[GLB_REQ_PSUM_WR]),
        .cluster_psum  (psum_port),
        .glb_psum      (glb_psum),
        .drain         (drain),
        .mesh_in_data  (p_in_data[n]),
        .mesh_in_valid (p_in_valid[n]),
        .mesh_out_data (p_out_data[n]),
        .mesh_out_valid(p_out_valid[n]),
        .credit_out    (p_credit_out[n]),
        .credit_in     (p_credit),
        .sent          (unit_sent[n][2])
    );
  end

  // ==========================================================================
  // GLB MODEL
  // ==========================================================================
  int gnt_pct;
  int pop_pct;
  int drain_pct;
  int ready_pct;
  logic [11:0] salt;
  bit inject_error;
  logic [NODES-1:0][UNITS-1:0] unit_sent;
  int sent_count[NODES][UNITS];
  int exp_sent[NODES][UNITS];  // words of the busier plane
  int exp_sent_total[NODES][UNITS];
  int error_node;
  int error_port;
  bit gnt_block;  // no grant on any port

  logic [NODES-1:0][PORTS-1:0] gnt_ok;
  logic [NODES-1:0][PORTS-1:0][GLB_RD_LATENCY-1:0] pipe_valid;
  logic [NODES-1:0][PORTS-1:0][GLB_RD_LATENCY-1:0] pipe_err;
  logic [NODES-1:0][PORTS-1:0][GLB_RD_LATENCY-1:0][GLB_LOCAL_W-1:0] pipe_addr;

  // Row contents name their node, row and layer, so a misrouted or stale word cannot match.
  function automatic logic [GLB_ROW_BITS-1:0] row_data(input int node, input logic [GLB_LOCAL_W-1:0] addr,
                                                       input logic [11:0] layer_salt);
    logic [GLB_ROW_BITS-1:0] d;
    for (int i = 0; i < GLB_LANES; i++) d[32*i+:32] = {4'(i), 4'(node), addr, layer_salt};
    return d;
  endfunction

  always_comb begin
    for (int n = 0; n < NODES; n++) begin
      for (int k = 0; k < PORTS; k++) begin
        glb_gnt[n][k] = glb_req[n][k] && gnt_ok[n][k] && !gnt_block;
        glb_rvalid[n][k] = pipe_valid[n][k][GLB_RD_LATENCY-1];
        glb_rerr[n][k] = pipe_err[n][k][GLB_RD_LATENCY-1];
        glb_rdata[n][k] = row_data(n, pipe_addr[n][k][GLB_RD_LATENCY-1], salt);
      end
    end
  end

  // expected psum writes, {addr, data} per node
  logic [GLB_LOCAL_W+GLB_ROW_BITS-1:0] exp_write[NODES][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      gnt_ok <= '0;
      pipe_valid <= '0;
      pipe_err <= '0;
    end else begin
      for (int n = 0; n < NODES; n++) begin
        for (int k = 0; k < PORTS; k++) begin
          gnt_ok[n][k] <= $urandom_range(99) < gnt_pct;
          pipe_valid[n][k] <= {pipe_valid[n][k][GLB_RD_LATENCY-2:0], glb_gnt[n][k] && !glb_we[n][k]};
          pipe_err[n][k] <= {pipe_err[n][k][GLB_RD_LATENCY-2:0], 1'b0};
          pipe_addr[n][k] <= {pipe_addr[n][k][GLB_RD_LATENCY-2:0], glb_addr[n][k]};
          if (glb_gnt[n][k] && !glb_we[n][k] && inject_error && n == error_node && k == error_port) begin
            pipe_err[n][k][0] <= 1'b1;
            inject_error = 1'b0;
          end
          if (glb_gnt[n][k] && glb_we[n][k]) begin
            check(k == GLB_REQ_PSUM_WR, $sformatf("write on GLB port %0d of node %0d", k, n));
            check(glb_lane_we[n][k] == '1, "psum write without every lane enabled");
            if (exp_write[n].size() == 0) begin
              check(1'b0, $sformatf("unexpected psum write at node %0d addr %h", n, glb_addr[n][k]));
            end else begin
              check(exp_write[n][0] == {glb_addr[n][k], glb_wdata[n][k]}, $sformatf(
                    "psum write at node %0d: addr %h, expected addr %h",
                    n,
                    glb_addr[n][k],
                    exp_write[n][0][GLB_ROW_BITS+:GLB_LOCAL_W]
                    ));
              void'(exp_write[n].pop_front());
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // CLUSTER BUFFER MODELS
  // ==========================================================================
  wide_t exp_word[NODES][PLANES][$];
  int buffer_count[NODES][PLANES];
  int received[NODES][PLANES];
  longint first_arrival[NODES][PLANES];
  longint last_arrival[NODES][PLANES];
  bit cluster_flush;
  bit expect_silence;

  always @(posedge clk) begin
    if (!rst_n) begin
      clu_credit <= '0;
      for (int n = 0; n < NODES; n++) begin
        for (int p = 0; p < PLANES; p++) buffer_count[n][p] = 0;
      end
    end else begin
      for (int n = 0; n < NODES; n++) begin
        for (int p = 0; p < PLANES; p++) begin
          clu_credit[n][p] <= 1'b0;
          if (cluster_flush || tile_abort) begin
            buffer_count[n][p] = 0;
          end else begin
            if (clu_valid[n][p]) begin
              check(!expect_silence, $sformatf("word at node %0d plane %0d after the abort", n, p));
              check(buffer_count[n][p] < NOC_BUF_DEPTH, $sformatf("buffer overflow at node %0d plane %0d", n, p));
              if (exp_word[n][p].size() == 0) begin
                check(1'b0, $sformatf("unexpected word at node %0d plane %0d", n, p));
              end else begin
                check(exp_word[n][p][0] == clu_data[n][p], $sformatf(
                      "word %0d at node %0d plane %0d: got %h expected %h",
                      received[n][p],
                      n,
                      p,
                      clu_data[n][p],
                      exp_word[n][p][0]
                      ));
                void'(exp_word[n][p].pop_front());
              end
              if (received[n][p] == 0) first_arrival[n][p] = cycle;
              last_arrival[n][p] = cycle;
              received[n][p]++;
            end
            if (buffer_count[n][p] > 0 && $urandom_range(99) < pop_pct) begin
              buffer_count[n][p]--;
              clu_credit[n][p] <= 1'b1;
            end
            if (clu_valid[n][p]) buffer_count[n][p]++;
          end
        end
      end
    end
  end

  // SENT WORDS
  always @(posedge clk) begin
    for (int n = 0; n < NODES; n++) begin
      for (int u = 0; u < UNITS; u++) if (rst_n && unit_sent[n][u]) sent_count[n][u]++;
    end
  end

  // ==========================================================================
  // DRAIN AND PSUM-IN MODELS
  // ==========================================================================
  wide_t drain_queue[NODES][$];
  wide_t exp_psum_in[NODES][$];

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_valid <= '0;
      drain_word_valid <= '0;
      gp_ready <= '0;
    end else begin
      for (int n = 0; n < NODES; n++) begin
        bit two;

        // DRAIN
        if (drain_valid[n] && drain_ready[n]) begin
          void'(drain_queue[n].pop_front());
          if (drain_word_valid[n][1]) void'(drain_queue[n].pop_front());
        end
        if (tile_abort || cluster_flush) begin
          drain_queue[n].delete();
          drain_valid[n] <= 1'b0;
        end else if (!drain_valid[n] || drain_ready[n]) begin
          if (drain_queue[n].size() > 0 && $urandom_range(99) < drain_pct) begin
            two = drain_queue[n].size() >= 2 && $urandom_range(1) == 1;
            drain_valid[n] <= 1'b1;
            drain_word_valid[n] <= two ? 2'b11 : 2'b01;
            drain_data[n][0] <= drain_queue[n][0];
            drain_data[n][1] <= two ? drain_queue[n][1] : '0;
          end else begin
            drain_valid[n] <= 1'b0;
          end
        end

        // PSUM-IN CONSUMER
        gp_ready[n] <= $urandom_range(99) < ready_pct;
        if (gp_valid[n] && gp_ready[n]) begin
          if (exp_psum_in[n].size() == 0) begin
            check(1'b0, $sformatf("unexpected psum-in word at node %0d", n));
          end else begin
            check(exp_psum_in[n][0] == gp_data[n], $sformatf("psum-in word at node %0d", n));
            void'(exp_psum_in[n].pop_front());
          end
        end
      end
    end
  end

  // ==========================================================================
  // TILE OUTPUT MONITOR
  // ==========================================================================
  int done_count [NODES][UNITS];
  int fault_count[NODES][UNITS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < NODES; n++) begin
        for (int u = 0; u < UNITS; u++) begin
          if (tile_done[n][u]) done_count[n][u]++;
          if (tile_fault[n][u]) begin
            fault_count[n][u]++;
            check(tile_code[n][u] == FAULT_ECC, "fault code is not ECC");
          end
        end
      end
    end
  end

  // DONE AFTER THE LAST ACCESS
  // GLB ports 2u and 2u + 1 belong to unit u. A unit that reports done has no
  // request up and no read data to come.
  bit check_done_idle;

  always @(posedge clk) begin
    if (rst_n && check_done_idle) begin
      for (int n = 0; n < NODES; n++) begin
        for (int u = 0; u < UNITS; u++) begin
          bit outstanding;
          outstanding = 1'b0;
          for (int k = 2 * u; k < 2 * u + 2; k++) outstanding |= glb_req[n][k] || pipe_valid[n][k] != '0;
          if (tile_done[n][u]) check(!outstanding, $sformatf("node %0d unit %0d done with a GLB access outstanding", n, u));
        end
      end
    end
  end

  // ==========================================================================
  // CONFIGURATION AND REFERENCE MODEL
  // ==========================================================================
  logic [31:0] desc[DESC_WORDS];
  cn_router_sel_t route_sel[PLANES][MAX_NODES];
  logic [NODES-1:0] node_mask;

  function automatic int node_row(input int node);
    return node / COLS;
  endfunction

  function automatic int node_col(input int node);
    return node % COLS;
  endfunction

  // Dimension-ordered routes, along the source row first, then along the
  // destination column. Returns 0 when two sources need one output.
  function automatic bit derive_routes(input int plane, input logic [31:0] table_word);
    int owner[MAX_NODES][NUM_DIRS];
    int need[MAX_NODES][NUM_DIRS];
    bit ok = 1'b1;
    for (int n = 0; n < MAX_NODES; n++) begin
      for (int o = 0; o < NUM_DIRS; o++) begin
        owner[n][o] = -1;
        need[n][o]  = int'(SEL_NONE);
      end
    end
    for (int d = 0; d < NODES; d++) begin
      int s;
      int r;
      int c;
      int input_sel;
      int hop[$];
      int hop_in[$];
      if (!table_word[4*d+3]) continue;
      s = int'(table_word[4*d+:3]);
      r = node_row(s);
      c = node_col(s);
      input_sel = int'(SEL_LOCAL);
      while (c != node_col(
          d
      )) begin
        if (node_col(d) > c) begin
          hop.push_back(r * COLS + c);
          hop.push_back(DIR_E);
          hop_in.push_back(input_sel);
          c++;
          input_sel = int'(SEL_WEST);
        end else begin
          hop.push_back(r * COLS + c);
          hop.push_back(DIR_W);
          hop_in.push_back(input_sel);
          c--;
          input_sel = int'(SEL_EAST);
        end
      end
      while (r != node_row(
          d
      )) begin
        if (node_row(d) > r) begin
          hop.push_back(r * COLS + c);
          hop.push_back(DIR_S);
          hop_in.push_back(input_sel);
          r++;
          input_sel = int'(SEL_NORTH);
        end else begin
          hop.push_back(r * COLS + c);
          hop.push_back(DIR_N);
          hop_in.push_back(input_sel);
          r--;
          input_sel = int'(SEL_SOUTH);
        end
      end
      hop.push_back(d);
      hop.push_back(DIR_L);
      hop_in.push_back(input_sel);
      for (int h = 0; h < hop_in.size(); h++) begin
        int node = hop[2*h];
        int o = hop[2*h+1];
        if (owner[node][o] == -1) begin
          owner[node][o] = s;
          need[node][o]  = hop_in[h];
        end else if (owner[node][o] != s || need[node][o] != hop_in[h]) begin
          ok = 1'b0;
        end
      end
    end
    for (int n = 0; n < MAX_NODES; n++) begin
      for (int o = 0; o < NUM_DIRS; o++) route_sel[plane][n][3*o+:3] = 3'(need[n][o]);
    end
    return ok;
  endfunction

  function automatic int random_member(input logic [NODES-1:0] set);
    int members[$];
    for (int n = 0; n < NODES; n++) if (set[n]) members.push_back(n);
    return members[$urandom_range(members.size()-1)];
  endfunction

  function automatic logic [31:0] entry(input logic [31:0] table_word, input int dest, input int source);
    logic [31:0] t = table_word;
    t[4*dest+:4] = {1'b1, 3'(source)};
    return t;
  endfunction

  // Weight and iact tables: high bandwidth, broadcast, grouped multicast,
  // interleaved single sources and random, retried until conflict free.
  function automatic logic [31:0] random_table(input int plane, input int mode);
    logic [31:0] t;
    for (int attempt = 0; attempt < 50; attempt++) begin
      t = '0;
      case (mode)
        0: for (int d = 0; d < NODES; d++) if (node_mask[d]) t = entry(t, d, d);
        1: begin
          int s = random_member(node_mask);
          for (int d = 0; d < NODES; d++) if (node_mask[d]) t = entry(t, d, s);
        end
        2: begin
          int group_cols = (COLS >= 2 && $urandom_range(1) == 1) ? 2 : COLS;
          for (int r = 0; r < ROWS; r++) begin
            for (int g = 0; g < COLS; g += group_cols) begin
              logic [NODES-1:0] group = '0;
              for (int c = g; c < g + group_cols; c++) if (node_mask[r*COLS+c]) group[r*COLS+c] = 1'b1;
              if (group != '0) begin
                int s = random_member(group);
                for (int d = 0; d < NODES; d++) if (group[d]) t = entry(t, d, s);
              end
            end
          end
        end
        3: begin
          int s = random_member(node_mask);
          for (int d = 0; d < NODES; d++) if (node_mask[d] && $urandom_range(2) != 0) t = entry(t, d, s);
        end
        default: begin
          for (int d = 0; d < NODES; d++) begin
            if (node_mask[d] && $urandom_range(3) != 0) t = entry(t, d, random_member(node_mask));
          end
        end
      endcase
      if (derive_routes(plane, t)) return t;
    end
    t = '0;
    for (int d = 0; d < NODES; d++) if (node_mask[d]) t = entry(t, d, d);
    void'(derive_routes(plane, t));
    return t;
  endfunction

  // Psum tables: unicast chains, each node a source at most once and never its own.
  function automatic logic [31:0] random_psum_table();
    logic [31:0] t;
    for (int attempt = 0; attempt < 50; attempt++) begin
      int order[$];
      t = '0;
      for (int n = 0; n < NODES; n++) if (node_mask[n]) order.push_back(n);
      order.shuffle();
      for (int i = 0; i + 1 < order.size(); i++) begin
        if ($urandom_range(3) != 0) t = entry(t, order[i+1], order[i]);
      end
      if (derive_routes(PLANE_PSUM, t)) return t;
    end
    t = '0;
    void'(derive_routes(PLANE_PSUM, t));
    return t;
  endfunction

  function automatic logic [31:0] random_nest_counts(input int max_words);
    logic [31:0] w;
    int total;
    do begin
      total = 1;
      for (int l = 0; l < NEST_LEVELS; l++) begin
        w[8*l+:8] = 8'($urandom_range(3));
        total *= int'(w[8*l+:8]) + 1;
      end
    end while (total > max_words);
    return w;
  endfunction

  task automatic random_config(input int max_words, input bit all_nodes);
    desc = '{default: '0};
    node_mask = all_nodes ? '1 : '0;
    while (node_mask == '0 || $countones(node_mask) < 2) node_mask = NODES'($urandom());
    desc[DW_HEADER] = 32'(DESC_VERSION);
    desc[DW_FLAGS]  = {4'b0, 1'($urandom_range(1)), 1'b0, 1'($urandom_range(1)), 1'b0, 8'b0, 8'(node_mask), 8'b0};
    for (int p = 0; p < NOC_PLANES; p++) desc[DW_ROUTE+p] = random_table(p, $urandom_range(4));
    desc[DW_ROUTE+PLANE_PSUM] = random_psum_table();
    for (int p = 0; p < NOC_PLANES; p++) begin
      int b = DW_SRC + SRC_WORDS * p;
      desc[b] = $urandom();
      desc[b][15] = $urandom_range(7) != 0;
      desc[b+1] = random_nest_counts(max_words);
      desc[b+2] = $urandom();
      desc[b+3] = $urandom();
      desc[b+4] = $urandom();
    end
    for (int b = DW_PSUM_RD; b <= DW_PSUM_WR; b += NEST_WORDS) begin
      desc[b] = $urandom_range(2047);
      desc[b][15] = $urandom_range(3) != 0;
      desc[b+1] = random_nest_counts(max_words);
      desc[b+2] = $urandom();
      desc[b+3] = $urandom();
    end
  endtask

  task automatic cfg_write(input int addr, input logic [31:0] data);
    cfg.valid <= 1'b1;
    cfg.addr  <= CFG_ADDR_W'(addr);
    cfg.data  <= data;
    @(posedge clk);
  endtask

  task automatic load_config();
    for (int w = 0; w < DESC_WORDS; w++) cfg_write(w, desc[w]);
    for (int p = 0; p < PLANES; p++) begin
      for (int n = 0; n < MAX_NODES; n++) cfg_write(CFG_ROUTER_BASE + p * MAX_NODES + n, 32'(route_sel[p][n]));
    end
    cfg.valid <= 1'b0;
    cfg.commit_compute <= 1'b1;
    @(posedge clk);
    cfg.commit_compute <= 1'b0;
    @(posedge clk);
    salt = 12'($urandom());
  endtask

  // Source walk of the specification, one word per step.
  function automatic void source_words(input int plane, input int node, input bit half, ref wide_t words[$]);
    int b = DW_SRC + SRC_WORDS * plane;
    logic [11:0] base = desc[b][11:0];
    bit streaming = desc[b][12];
    bit resident = desc[b][13];
    logic [11:0] walk_words = 12'd1;
    logic [3:0] tag_row = desc[b][19:16];
    logic [3:0] tag_col = desc[b][23:20];
    logic [3:0] add_row = desc[b][27:24];
    logic [3:0] add_col = desc[b][31:28];
    int count[NEST_LEVELS];
    logic [15:0] stride[NEST_LEVELS];
    logic [3:0] row_step[NEST_LEVELS];
    logic [3:0] col_step[NEST_LEVELS];
    for (int l = 0; l < NEST_LEVELS; l++) begin
      count[l] = int'(desc[b+1][8*l+:8]) + 1;
      stride[l] = desc[b+2+l/2][16*(l%2)+:16];
      row_step[l] = desc[b+4][4*l+:4];
      col_step[l] = desc[b+4][16+4*l+:4];
      walk_words = walk_words * 12'(count[l]);
    end
    if (resident) base = base + 12'(tile_rank) * walk_words;
    for (int j0 = 0; j0 < count[0]; j0++) begin
      for (int j1 = 0; j1 < count[1]; j1++) begin
        for (int j2 = 0; j2 < count[2]; j2++) begin
          for (int j3 = 0; j3 < count[3]; j3++) begin
            logic [11:0] row;
            logic [3:0] r0, c0;
            cn_noc_word_t word;
            row = base + 12'(j0) * stride[0][11:0] + 12'(j1) * stride[1][11:0] + 12'(j2) * stride[2][11:0] +
                12'(j3) * stride[3][11:0];
            if (streaming && half) row[11] = !row[11];
            r0 = tag_row + 4'(j0) * row_step[0] + 4'(j1) * row_step[1] + 4'(j2) * row_step[2] + 4'(j3) * row_step[3];
            c0 = tag_col + 4'(j0) * col_step[0] + 4'(j1) * col_step[1] + 4'(j2) * col_step[2] + 4'(j3) * col_step[3];
            word.tag[0].row = r0;
            word.tag[0].col = c0;
            word.tag[1].row = r0 + add_row;
            word.tag[1].col = c0 + add_col;
            word.data = row_data(node, row, salt);
            words.push_back(wide_t'(word));
          end
        end
      end
    end
  endfunction

  function automatic void psum_rows(input int b, ref logic [10:0] rows[$]);
    int count[NEST_LEVELS];
    logic [15:0] stride[NEST_LEVELS];
    for (int l = 0; l < NEST_LEVELS; l++) begin
      count[l]  = int'(desc[b+1][8*l+:8]) + 1;
      stride[l] = desc[b+2+l/2][16*(l%2)+:16];
    end
    for (int j0 = 0; j0 < count[0]; j0++) begin
      for (int j1 = 0; j1 < count[1]; j1++) begin
        for (int j2 = 0; j2 < count[2]; j2++) begin
          for (int j3 = 0; j3 < count[3]; j3++) begin
            rows.push_back(
                desc[b][10:0] + 11'(j0) * stride[0][10:0] + 11'(j1) * stride[1][10:0] +
                           11'(j2) * stride[2][10:0] + 11'(j3) * stride[3][10:0]);
          end
        end
      end
    end
  endfunction

  function automatic wide_t random_wide();
    wide_t w;
    for (int i = 0; i < PSUM_WORD_W / 32; i++) w[32*i+:32] = $urandom();
    return w;
  endfunction

  // Fill every expectation of one tile. The rank is drawn here and held for the tile.
  task automatic expect_tile(input bit half, input bit first, input bit last);
    logic [31:0] psum_table = desc[DW_ROUTE+PLANE_PSUM];
    bit to_glb = desc[DW_FLAGS][25:24] == DRAIN_GLB;
    bit psum_in_glb = desc[DW_FLAGS][27];
    tile_rank = 8'($urandom());
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < PLANES; p++) begin
        exp_word[n][p].delete();
        received[n][p] = 0;
      end
      exp_write[n].delete();
      exp_psum_in[n].delete();
      drain_queue[n].delete();
      for (int u = 0; u < UNITS; u++) begin
        sent_count[n][u] = 0;
        exp_sent[n][u] = 0;
        exp_sent_total[n][u] = 0;
      end
    end

    // weight and iact planes
    for (int p = 0; p < NOC_PLANES; p++) begin
      logic [31:0] t = desc[DW_ROUTE+p];
      bit enabled = desc[DW_SRC+SRC_WORDS*p][15];
      bit [NODES-1:0] sending = '0;
      for (int d = 0; d < NODES; d++) begin
        int s = int'(t[4*d+:3]);
        if (t[4*d+3] && enabled && node_mask[s]) begin
          wide_t words[$];
          source_words(p, s, half, words);
          foreach (words[i]) exp_word[d][p].push_back(words[i]);
          // a multicast word is sent once
          if (!sending[s]) begin
            if (words.size() > exp_sent[s][p/2]) exp_sent[s][p/2] = words.size();
            exp_sent_total[s][p/2] += words.size();
          end
          sending[s] = 1'b1;
        end
      end
    end

    // psum plane, reader and writer
    for (int n = 0; n < NODES; n++) begin
      bit source = 1'b0;
      int dest = 0;
      for (int d = 0; d < NODES; d++) begin
        if (psum_table[4*d+3] && int'(psum_table[4*d+:3]) == n) begin
          source = 1'b1;
          dest   = d;
        end
      end
      if (!node_mask[n]) continue;
      if (source) begin
        int words = $urandom_range(1, 40);
        for (int i = 0; i < words; i++) begin
          wide_t w = random_wide();
          drain_queue[n].push_back(w);
          exp_word[dest][PLANE_PSUM].push_back(w);
        end
        exp_sent[n][2] = words;
        exp_sent_total[n][2] = words;
      end else if (desc[DW_PSUM_WR][15] && (!last || to_glb)) begin
        logic [10:0] rows[$];
        psum_rows(DW_PSUM_WR, rows);
        foreach (rows[i]) begin
          wide_t w = random_wide();
          drain_queue[n].push_back(w);
          exp_write[n].push_back({1'b0, rows[i], w[127:0]});
          exp_write[n].push_back({1'b1, rows[i], w[255:128]});
        end
      end
      if (desc[DW_PSUM_RD][15] && !source && (!first || psum_in_glb)) begin
        logic [10:0] rows[$];
        psum_rows(DW_PSUM_RD, rows);
        foreach (rows[i]) begin
          exp_psum_in[n].push_back({row_data(n, {1'b1, rows[i]}, salt), row_data(n, {1'b0, rows[i]}, salt)});
        end
      end
    end
  endtask

  function automatic bit all_delivered();
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < PLANES; p++) if (exp_word[n][p].size() != 0 || buffer_count[n][p] != 0) return 1'b0;
      if (exp_write[n].size() != 0 || exp_psum_in[n].size() != 0 || drain_queue[n].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit all_done();
    for (int n = 0; n < NODES; n++) for (int u = 0; u < UNITS; u++) if (done_count[n][u] == 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic pulse_start(input bit half, input bit first, input bit last);
    for (int n = 0; n < NODES; n++) begin
      for (int u = 0; u < UNITS; u++) begin
        done_count[n][u]  = 0;
        fault_count[n][u] = 0;
      end
    end
    tile_half  <= half;
    tile_first <= first;
    tile_last  <= last;
    tile_start <= 1'b1;
    @(posedge clk);
    tile_start <= 1'b0;
  endtask

  task automatic check_quiet(input string what);
    repeat (10) @(posedge clk);
    check(tile_empty == '1, $sformatf("%s: network not empty or credits not full (%b)", what, tile_empty));
    for (int n = 0; n < NODES; n++) begin
      for (int u = 0; u < UNITS; u++) begin
        check(done_count[n][u] == 1, $sformatf("%s: node %0d unit %0d done %0d times", what, n, u, done_count[n][u]));
      end
    end
  endtask

  // One tile to completion, with every delivery checked.
  task automatic run_tile(input bit half, input bit first, input bit last, input bit expect_fault);
    int waited = 0;
    int faults = 0;
    expect_tile(half, first, last);
    pulse_start(half, first, last);
    while (!(all_done() && all_delivered()) && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    check(waited < TIMEOUT, "tile timed out");
    if (waited >= TIMEOUT) begin
      for (int n = 0; n < NODES; n++) begin
        for (int p = 0; p < PLANES; p++) begin
          if (exp_word[n][p].size() != 0) $display("  node %0d plane %0d missing %0d", n, p, exp_word[n][p].size());
        end
        if (exp_write[n].size() != 0) $display("  node %0d missing %0d writes", n, exp_write[n].size());
        if (exp_psum_in[n].size() != 0) $display("  node %0d missing %0d psum-in", n, exp_psum_in[n].size());
        $display("  node %0d done %0d %0d %0d", n, done_count[n][0], done_count[n][1], done_count[n][2]);
      end
    end
    check_quiet("tile end");
    for (int n = 0; n < NODES; n++) for (int u = 0; u < UNITS; u++) faults += fault_count[n][u];
    // Both planes of a stop may send in one cycle, which gives one pulse.
    if (!expect_fault) begin
      for (int n = 0; n < NODES; n++) begin
        for (int u = 0; u < UNITS; u++) begin
          check(sent_count[n][u] >= exp_sent[n][u] && sent_count[n][u] <= exp_sent_total[n][u], $sformatf(
                "node %0d unit %0d reported %0d cycles with a word sent, expected %0d to %0d", n, u,
                sent_count[n][u], exp_sent[n][u], exp_sent_total[n][u]));
        end
      end
    end
    check(expect_fault ? faults == 1 : faults == 0, $sformatf("%0d faults reported", faults));
  endtask

  // Abort part way through a tile, then check that nothing is left.
  task automatic run_abort(input int after);
    int waited = 0;
    expect_tile(1'b0, 1'b1, 1'b1);
    pulse_start(1'b0, 1'b1, 1'b1);
    repeat (after) @(posedge clk);
    for (int n = 0; n < NODES; n++) for (int u = 0; u < UNITS; u++) done_count[n][u] = 0;
    tile_abort <= 1'b1;
    @(posedge clk);
    tile_abort <= 1'b0;
    expect_silence = 1'b1;
    while (!all_done() && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 200, "abort did not finish");
    drop_expected();
    check_quiet("abort");
    expect_silence = 1'b0;
  endtask

  // long walks on every plane, so that an abort lands mid-stream
  task automatic load_abort_config();
    gnt_pct = $urandom_range(60, 100);
    pop_pct = $urandom_range(20, 100);
    random_config(250, 1'b1);
    for (int p = 0; p < NOC_PLANES; p++) begin
      desc[DW_SRC+SRC_WORDS*p][15] = 1'b1;
      desc[DW_SRC+SRC_WORDS*p+1]   = {8'd149, 8'd0, 8'd0, 8'd0};
    end
    load_config();
  endtask

  task automatic drop_expected();
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < PLANES; p++) begin
        exp_word[n][p].delete();
      end
      exp_write[n].delete();
      exp_psum_in[n].delete();
    end
  endtask

  // Abort while the GLB grants nothing, and hold the grants past the flush
  // window. Units with a request still waiting then must not report done
  // until their reads have been granted and have returned.
  task automatic run_abort_held_grant(input int after);
    logic [NODES-1:0][UNITS-1:0] waiting;
    int waited = 0;
    expect_tile(1'b0, 1'b1, 1'b1);
    pulse_start(1'b0, 1'b1, 1'b1);
    repeat (after) @(posedge clk);
    gnt_block <= 1'b1;
    repeat (2) @(posedge clk);
    for (int n = 0; n < NODES; n++) for (int u = 0; u < UNITS; u++) done_count[n][u] = 0;
    check_done_idle = 1'b1;
    tile_abort <= 1'b1;
    @(posedge clk);
    tile_abort <= 1'b0;
    expect_silence = 1'b1;
    repeat (FLUSH_CYCLES + 16) @(posedge clk);

    // units still waiting are not done, every other unit is
    for (int n = 0; n < NODES; n++) begin
      for (int u = 0; u < UNITS; u++) begin
        waiting[n][u] = 1'b0;
        for (int k = 2 * u; k < 2 * u + 2; k++) waiting[n][u] |= glb_req[n][k];
        check(done_count[n][u] == (waiting[n][u] ? 0 : 1), $sformatf(
              "held grants: node %0d unit %0d done %0d times, %s",
              n,
              u,
              done_count[n][u],
              waiting[n][u] ? "a request still waiting" : "no request waiting"
              ));
      end
    end
    check(waiting != '0, "held grants: no request waited past the flush window");

    gnt_block <= 1'b0;
    while (!all_done() && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 200, "held grants: abort did not finish");
    drop_expected();
    check_quiet("abort with held grants");
    check_done_idle = 1'b0;
    expect_silence = 1'b0;
  endtask

  // Full-rate streaming: one long walk per plane, every grant and pop at once.
  task automatic run_rate();
    int  measured;
    real lowest;
    gnt_pct = 100;
    pop_pct = 100;
    drain_pct = 100;
    ready_pct = 100;
    desc = '{default: '0};
    node_mask = '1;
    desc[DW_FLAGS] = {16'b0, 8'(node_mask), 8'b0};
    desc[DW_ROUTE+0] = random_table(0, 1);  // broadcast
    desc[DW_ROUTE+1] = random_table(1, 0);  // high bandwidth
    desc[DW_ROUTE+2] = random_table(2, 2);  // grouped multicast
    desc[DW_ROUTE+3] = random_table(3, 3);  // one source, random subset
    desc[DW_ROUTE+PLANE_PSUM] = random_psum_table();
    for (int p = 0; p < NOC_PLANES; p++) begin
      int b = DW_SRC + SRC_WORDS * p;
      desc[b] = $urandom();
      desc[b][15] = 1'b1;
      desc[b+1] = {8'd199, 8'd0, 8'd0, 8'd0};
      desc[b+2] = $urandom();
      desc[b+3] = $urandom();
      desc[b+4] = $urandom();
    end
    load_config();
    run_tile(1'b0, 1'b1, 1'b1, 1'b0);
    measured = 0;
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < NOC_PLANES; p++) begin
        if (received[n][p] >= 100) begin
          real rate = real'(received[n][p]) / real'(last_arrival[n][p] - first_arrival[n][p] + 1);
          check(rate >= 0.95, $sformatf("node %0d plane %0d streamed %0.3f words per cycle", n, p, rate));
          if (measured == 0 || rate < lowest) lowest = rate;
          measured++;
        end
      end
    end
    check(measured > 0, "no stream long enough to measure");
    $display("[%0dx%0d] full-rate streams: %0d measured, lowest %0.3f words per cycle", ROWS, COLS, measured, lowest);
  endtask

  // ==========================================================================
  // TEST SEQUENCE
  // ==========================================================================
  initial begin
    passed = 0;
    failed = 0;
    finished = 1'b0;
    cfg.valid = 1'b0;
    cfg.addr = '0;
    cfg.data = '0;
    cfg.commit_load = 1'b0;
    cfg.commit_compute = 1'b0;
    cfg.commit_store = 1'b0;
    tile_start = 1'b0;
    tile_abort = 1'b0;
    tile_half = 1'b0;
    tile_first = 1'b0;
    tile_last = 1'b0;
    tile_rank = '0;
    cluster_flush = 1'b0;
    expect_silence = 1'b0;
    inject_error = 1'b0;
    gnt_block = 1'b0;
    check_done_idle = 1'b0;
    gnt_pct = 100;
    pop_pct = 100;
    drain_pct = 100;
    ready_pct = 100;
    salt = '0;
    drain_data = '0;
    wait (rst_n && seed != 0);
    void'($urandom(seed + ENV_ID));
    repeat (5) @(posedge clk);
    check(tile_empty == '1, "network not empty after reset");

    // RANDOM LAYERS
    for (int layer = 0; layer < 12; layer++) begin
      gnt_pct   = $urandom_range(40, 100);
      pop_pct   = $urandom_range(20, 100);
      drain_pct = $urandom_range(30, 100);
      ready_pct = $urandom_range(30, 100);
      random_config(48, layer % 3 != 2);
      load_config();
      for (int t = 0; t < 3; t++) begin
        run_tile(1'(t), 1'(t == 0), 1'(t == 2), 1'b0);
      end
    end

    // FULL RATE
    run_rate();

    // ABORT IN MID-STREAM
    for (int i = 0; i < 3; i++) begin
      load_abort_config();
      run_abort($urandom_range(20, 120));
      run_tile(1'b1, 1'b1, 1'b1, 1'b0);
    end

    // UNCORRECTABLE READ
    gnt_pct = 100;
    pop_pct = 70;
    random_config(40, 1'b1);
    desc[DW_ROUTE]   = random_table(0, 0);
    desc[DW_SRC][15] = 1'b1;
    load_config();
    error_node   = $urandom_range(NODES - 1);
    error_port   = GLB_REQ_WSRC0;
    inject_error = 1'b1;
    run_tile(1'b0, 1'b1, 1'b1, 1'b1);
    check(!inject_error, "error injection never reached a read");

    // UNCORRECTABLE PSUM READ
    // No psum table, because a psum source leaves its reader idle.
    random_config(40, 1'b1);
    desc[DW_ROUTE+PLANE_PSUM] = '0;
    desc[DW_PSUM_RD][15] = 1'b1;
    load_config();
    error_node   = $urandom_range(NODES - 1);
    error_port   = GLB_REQ_PSUM_RD;
    inject_error = 1'b1;
    run_tile(1'b0, 1'b0, 1'b1, 1'b1);
    check(!inject_error, "psum error injection never reached a read");

    // ABORT WITH GRANTS HELD
    for (int i = 0; i < 3; i++) begin
      load_abort_config();
      run_abort_held_grant($urandom_range(10, 60));
      run_tile(1'b1, 1'b1, 1'b1, 1'b0);
    end

    finished = 1'b1;
  end

endmodule
