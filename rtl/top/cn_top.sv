// Cenote-NPU instance: mesh of nodes with command processor, DMA and registers.
module cn_top
  import cn_pkg::*;
#(
    parameter int unsigned MESH_ROWS = 2,
    parameter int unsigned MESH_COLS = 4,
    parameter int unsigned PES = PES_PER_CLUSTER,
    parameter int unsigned IACT_DEPTH = IACT_RF_DEPTH,
    parameter int unsigned WGT_DEPTH = WGT_RF_DEPTH,
    parameter int unsigned PSUM_DEPTH = PSUM_RF_DEPTH,
    parameter int unsigned DRAIN_DEPTH = DRAIN_QUEUE_DEPTH,
    parameter int unsigned PPU_LANE_WORDS = cn_ppu_pkg::OUT_WORDS,
    parameter int unsigned ROB_SLOTS = AXI_LOAD_SLOTS,
    parameter int unsigned ROB_ORDER_DEPTH = cn_dma_pkg::ROB_ORDER_ENTRIES,
    parameter int unsigned WRITE_BURSTS = AXI_MAX_WRITES
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] instance_id,

    // AXI4-Lite register slave
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    // AXI4 memory master
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,

    output logic irq,

    // semaphore link
    output logic       sem_tx_valid,
    input  logic       sem_tx_ready,
    output logic [1:0] sem_tx_dest,
    output logic [3:0] sem_tx_index,
    input  logic       sem_rx_valid,
    output logic       sem_rx_ready,
    input  logic [1:0] sem_rx_src,
    input  logic [3:0] sem_rx_index
);

  localparam int unsigned NODES = MESH_ROWS * MESH_COLS;

  // ==========================================================================
  // UNIT LINKS
  // ==========================================================================
  cn_axi_if axi ();
  cn_axil_if axil ();
  cn_sem_if sem_tx ();
  cn_sem_if sem_rx ();
  cn_csr_if csr ();
  cn_glb_status_if glb_status ();
  cn_cfg_if cfg ();
  cn_fetch_if fetch ();
  cn_load_if load ();
  cn_store_if store ();
  cn_glb_dma_if glb_dma ();
  cn_glb_slice_if glb_slice[NODES] ();
  cn_tile_if tile[NODES] ();
  cn_perf_if perf ();

  // ==========================================================================
  // FLAT PORTS
  // ==========================================================================
  assign axil.aw_valid  = s_axil_awvalid;
  assign s_axil_awready = axil.aw_ready;
  assign axil.aw_addr   = s_axil_awaddr;
  assign axil.w_valid   = s_axil_wvalid;
  assign s_axil_wready  = axil.w_ready;
  assign axil.w_data    = s_axil_wdata;
  assign axil.w_strb    = s_axil_wstrb;
  assign s_axil_bvalid  = axil.b_valid;
  assign axil.b_ready   = s_axil_bready;
  assign s_axil_bresp   = axil.b_resp;
  assign axil.ar_valid  = s_axil_arvalid;
  assign s_axil_arready = axil.ar_ready;
  assign axil.ar_addr   = s_axil_araddr;
  assign s_axil_rvalid  = axil.r_valid;
  assign axil.r_ready   = s_axil_rready;
  assign s_axil_rdata   = axil.r_data;
  assign s_axil_rresp   = axil.r_resp;

  assign m_axi_arvalid  = axi.ar_valid;
  assign axi.ar_ready   = m_axi_arready;
  assign m_axi_arid     = axi.ar_id;
  assign m_axi_araddr   = axi.ar_addr;
  assign m_axi_arlen    = axi.ar_len;
  assign m_axi_arsize   = axi.ar_size;
  assign m_axi_arburst  = axi.ar_burst;
  assign axi.r_valid    = m_axi_rvalid;
  assign m_axi_rready   = axi.r_ready;
  assign axi.r_id       = m_axi_rid;
  assign axi.r_data     = m_axi_rdata;
  assign axi.r_resp     = m_axi_rresp;
  assign axi.r_last     = m_axi_rlast;
  assign m_axi_awvalid  = axi.aw_valid;
  assign axi.aw_ready   = m_axi_awready;
  assign m_axi_awid     = axi.aw_id;
  assign m_axi_awaddr   = axi.aw_addr;
  assign m_axi_awlen    = axi.aw_len;
  assign m_axi_awsize   = axi.aw_size;
  assign m_axi_awburst  = axi.aw_burst;
  assign m_axi_wvalid   = axi.w_valid;
  assign axi.w_ready    = m_axi_wready;
  assign m_axi_wdata    = axi.w_data;
  assign m_axi_wstrb    = axi.w_strb;
  assign m_axi_wlast    = axi.w_last;
  assign axi.b_valid    = m_axi_bvalid;
  assign m_axi_bready   = axi.b_ready;
  assign axi.b_id       = m_axi_bid;
  assign axi.b_resp     = m_axi_bresp;

  assign sem_tx_valid   = sem_tx.valid;
  assign sem_tx.ready   = sem_tx_ready;
  assign sem_tx_dest    = sem_tx.instance_id;
  assign sem_tx_index   = sem_tx.index;
  assign sem_rx.valid   = sem_rx_valid;
  assign sem_rx_ready   = sem_rx.ready;
  assign sem_rx.instance_id = sem_rx_src;
  assign sem_rx.index   = sem_rx_index;

  // ==========================================================================
  // CONTROL, COMMAND AND MEMORY UNITS
  // ==========================================================================
  cn_csr u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .instance_id(instance_id),
      .axil       (axil),
      .ctl        (csr),
      .glb_status (glb_status),
      .perf       (perf),
      .sem_tx     (sem_tx),
      .sem_rx     (sem_rx),
      .irq        (irq)
  );

  cn_cmd #(
      .NODES     (NODES),
      .MESH_ROWS (MESH_ROWS),
      .MESH_COLS (MESH_COLS),
      .IACT_DEPTH(IACT_DEPTH),
      .WGT_DEPTH (WGT_DEPTH)
  ) u_cmd (
      .clk  (clk),
      .rst_n(rst_n),
      .csr  (csr),
      .fetch(fetch),
      .load (load),
      .store(store),
      .cfg  (cfg),
      .tile (tile)
  );

  cn_dma #(
      .ROB_SLOTS      (ROB_SLOTS),
      .ROB_ORDER_DEPTH(ROB_ORDER_DEPTH),
      .WRITE_BURSTS   (WRITE_BURSTS)
  ) u_dma (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi),
      .fetch(fetch),
      .load (load),
      .store(store),
      .cfg  (cfg),
      .glb  (glb_dma)
  );

  cn_glb_fabric #(
      .NODES(NODES)
  ) u_glb_fabric (
      .clk   (clk),
      .rst_n (rst_n),
      .dma   (glb_dma),
      .slice (glb_slice),
      .status(glb_status)
  );

  // ==========================================================================
  // MESH
  // ==========================================================================
  cn_noc_word_t [NODES-1:0][1:0][3:0] wnoc_out_data;
  logic [NODES-1:0][1:0][3:0] wnoc_out_valid;
  cn_noc_word_t [NODES-1:0][1:0][3:0] wnoc_in_data;
  logic [NODES-1:0][1:0][3:0] wnoc_in_valid;
  cn_noc_word_t [NODES-1:0][1:0][3:0] inoc_out_data;
  logic [NODES-1:0][1:0][3:0] inoc_out_valid;
  cn_noc_word_t [NODES-1:0][1:0][3:0] inoc_in_data;
  logic [NODES-1:0][1:0][3:0] inoc_in_valid;
  logic [NODES-1:0][3:0][PSUM_WORD_W-1:0] pnoc_out_data;
  logic [NODES-1:0][3:0] pnoc_out_valid;
  logic [NODES-1:0][3:0][PSUM_WORD_W-1:0] pnoc_in_data;
  logic [NODES-1:0][3:0] pnoc_in_valid;

  logic [NODES-1:0][1:0] wnoc_credit_out;
  logic [NODES-1:0][1:0] inoc_credit_out;
  logic [NODES-1:0] pnoc_credit_out;
  logic [1:0][MAX_NODES-1:0] wnoc_credit;
  logic [1:0][MAX_NODES-1:0] inoc_credit;
  logic [MAX_NODES-1:0] pnoc_credit;

  // CREDIT WIRES
  always_comb begin
    wnoc_credit = '0;
    inoc_credit = '0;
    pnoc_credit = '0;
    for (int n = 0; n < NODES; n++) begin
      for (int p = 0; p < 2; p++) begin
        wnoc_credit[p][n] = wnoc_credit_out[n][p];
        inoc_credit[p][n] = inoc_credit_out[n][p];
      end
      pnoc_credit[n] = pnoc_credit_out[n];
    end
  end

  // NEIGHBOUR LINKS
  // An input with no neighbour behind it is tied off.
  for (genvar n = 0; n < NODES; n++) begin : g_link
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

    for (genvar p = 0; p < 2; p++) begin : g_plane
      assign wnoc_in_data[n][p][DIR_N]  = HAS_N ? wnoc_out_data[NODE_N][p][DIR_S] : '0;
      assign wnoc_in_valid[n][p][DIR_N] = HAS_N ? wnoc_out_valid[NODE_N][p][DIR_S] : 1'b0;
      assign wnoc_in_data[n][p][DIR_S]  = HAS_S ? wnoc_out_data[NODE_S][p][DIR_N] : '0;
      assign wnoc_in_valid[n][p][DIR_S] = HAS_S ? wnoc_out_valid[NODE_S][p][DIR_N] : 1'b0;
      assign wnoc_in_data[n][p][DIR_E]  = HAS_E ? wnoc_out_data[NODE_E][p][DIR_W] : '0;
      assign wnoc_in_valid[n][p][DIR_E] = HAS_E ? wnoc_out_valid[NODE_E][p][DIR_W] : 1'b0;
      assign wnoc_in_data[n][p][DIR_W]  = HAS_W ? wnoc_out_data[NODE_W][p][DIR_E] : '0;
      assign wnoc_in_valid[n][p][DIR_W] = HAS_W ? wnoc_out_valid[NODE_W][p][DIR_E] : 1'b0;

      assign inoc_in_data[n][p][DIR_N]  = HAS_N ? inoc_out_data[NODE_N][p][DIR_S] : '0;
      assign inoc_in_valid[n][p][DIR_N] = HAS_N ? inoc_out_valid[NODE_N][p][DIR_S] : 1'b0;
      assign inoc_in_data[n][p][DIR_S]  = HAS_S ? inoc_out_data[NODE_S][p][DIR_N] : '0;
      assign inoc_in_valid[n][p][DIR_S] = HAS_S ? inoc_out_valid[NODE_S][p][DIR_N] : 1'b0;
      assign inoc_in_data[n][p][DIR_E]  = HAS_E ? inoc_out_data[NODE_E][p][DIR_W] : '0;
      assign inoc_in_valid[n][p][DIR_E] = HAS_E ? inoc_out_valid[NODE_E][p][DIR_W] : 1'b0;
      assign inoc_in_data[n][p][DIR_W]  = HAS_W ? inoc_out_data[NODE_W][p][DIR_E] : '0;
      assign inoc_in_valid[n][p][DIR_W] = HAS_W ? inoc_out_valid[NODE_W][p][DIR_E] : 1'b0;
    end

    assign pnoc_in_data[n][DIR_N]  = HAS_N ? pnoc_out_data[NODE_N][DIR_S] : '0;
    assign pnoc_in_valid[n][DIR_N] = HAS_N ? pnoc_out_valid[NODE_N][DIR_S] : 1'b0;
    assign pnoc_in_data[n][DIR_S]  = HAS_S ? pnoc_out_data[NODE_S][DIR_N] : '0;
    assign pnoc_in_valid[n][DIR_S] = HAS_S ? pnoc_out_valid[NODE_S][DIR_N] : 1'b0;
    assign pnoc_in_data[n][DIR_E]  = HAS_E ? pnoc_out_data[NODE_E][DIR_W] : '0;
    assign pnoc_in_valid[n][DIR_E] = HAS_E ? pnoc_out_valid[NODE_E][DIR_W] : 1'b0;
    assign pnoc_in_data[n][DIR_W]  = HAS_W ? pnoc_out_data[NODE_W][DIR_E] : '0;
    assign pnoc_in_valid[n][DIR_W] = HAS_W ? pnoc_out_valid[NODE_W][DIR_E] : 1'b0;
  end

  // NODES
  logic [NODES-1:0] node_step;
  logic [NODES-1:0] node_stall_input;
  logic [NODES-1:0] node_stall_drain;

  for (genvar n = 0; n < NODES; n++) begin : g_node
    cn_node #(
        .NODE          (n),
        .MESH_ROWS     (MESH_ROWS),
        .MESH_COLS     (MESH_COLS),
        .PES           (PES),
        .IACT_DEPTH    (IACT_DEPTH),
        .WGT_DEPTH     (WGT_DEPTH),
        .PSUM_DEPTH    (PSUM_DEPTH),
        .DRAIN_DEPTH   (DRAIN_DEPTH),
        .PPU_LANE_WORDS(PPU_LANE_WORDS)
    ) u_node (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg            (cfg),
        .tile           (tile[n]),
        .glb_fabric     (glb_slice[n]),
        .wnoc_in_data   (wnoc_in_data[n]),
        .wnoc_in_valid  (wnoc_in_valid[n]),
        .wnoc_out_data  (wnoc_out_data[n]),
        .wnoc_out_valid (wnoc_out_valid[n]),
        .inoc_in_data   (inoc_in_data[n]),
        .inoc_in_valid  (inoc_in_valid[n]),
        .inoc_out_data  (inoc_out_data[n]),
        .inoc_out_valid (inoc_out_valid[n]),
        .pnoc_in_data   (pnoc_in_data[n]),
        .pnoc_in_valid  (pnoc_in_valid[n]),
        .pnoc_out_data  (pnoc_out_data[n]),
        .pnoc_out_valid (pnoc_out_valid[n]),
        .wnoc_credit_out(wnoc_credit_out[n]),
        .wnoc_credit_in (wnoc_credit),
        .inoc_credit_out(inoc_credit_out[n]),
        .inoc_credit_in (inoc_credit),
        .pnoc_credit_out(pnoc_credit_out[n]),
        .pnoc_credit_in (pnoc_credit),
        .perf_step       (node_step[n]),
        .perf_stall_input(node_stall_input[n]),
        .perf_stall_drain(node_stall_drain[n])
    );
  end

  // ==========================================================================
  // PERFORMANCE EVENTS
  // ==========================================================================
  always_comb begin
    perf.step        = '0;
    perf.stall_input = '0;
    perf.stall_drain = '0;
    for (int n = 0; n < NODES; n++) begin
      perf.step[n]        = node_step[n];
      perf.stall_input[n] = node_stall_input[n];
      perf.stall_drain[n] = node_stall_drain[n];
    end
  end

  assign perf.read_issue  = m_axi_arvalid && m_axi_arready;
  assign perf.read_beat   = m_axi_rvalid && m_axi_rready;
  assign perf.read_finish = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign perf.write_beat  = m_axi_wvalid && m_axi_wready;
  assign perf.glb_write   = |(glb_dma.wr_valid & glb_dma.wr_ready);

endmodule
