// Instance testbench: SoC models around cn_top, driven by a case script.
module tb_top;
  import cn_tb_pkg::*;

  // ==========================================================================
  // CLOCK, RESET AND STRAP
  // ==========================================================================
  cn_tb_clock_if clock_if ();

  logic [1:0] instance_id;
  longint unsigned max_cycles;

  initial begin
    clock_if.clk   = 1'b0;
    clock_if.rst_n = 1'b0;
    forever #5 clock_if.clk = !clock_if.clk;
  end

  // The psum checker flags exist only in builds that define CN_TB_PSUM_CREDIT.
`ifdef CN_TB_PSUM_CREDIT
  assign clock_if.psum_credit_known = 1'b1;
  for (genvar n = 0; n < 8; n++) begin : g_psum_credit
    assign clock_if.psum_credit_out[n] = u_dut.g_node[n].u_node.u_pnoc.u_checker.credit_ran_out;
  end
`else
  assign clock_if.psum_credit_known = 1'b0;
  assign clock_if.psum_credit_out   = '0;
`endif

  always @(posedge clock_if.clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) abort_run($sformatf("watchdog: %0d cycles", max_cycles));
  end

  // PROGRESS WATCHDOG
  // A hung layer leaves the script polling a register, which is no progress.
  // The longest stall of a passing case, the GLB scrub, is about a third of
  // the limit.
  localparam longint unsigned STALL_LIMIT = 64'd100_000;
  logic irq_q;

  always @(posedge clock_if.clk) begin
    irq_q <= axil_if.irq;
    if (axi_if.ar_valid && axi_if.ar_ready || axi_if.r_valid && axi_if.r_ready ||
        axi_if.aw_valid && axi_if.aw_ready || axi_if.w_valid && axi_if.w_ready ||
        axi_if.b_valid && axi_if.b_ready || sem_if.tx_valid && sem_if.tx_ready ||
        sem_if.rx_valid && sem_if.rx_ready || axil_if.irq !== irq_q)
      note_progress();
    if (cycle - last_progress > STALL_LIMIT)
      abort_run($sformatf("watchdog: no step of the script and no DRAM, semaphore or interrupt traffic for %0d cycles",
                          STALL_LIMIT));
  end

  // ==========================================================================
  // LINKS
  // ==========================================================================
  cn_tb_axil_if axil_if (
      .clk  (clock_if.clk),
      .rst_n(clock_if.rst_n)
  );

  cn_tb_axi_if axi_if (
      .clk  (clock_if.clk),
      .rst_n(clock_if.rst_n)
  );

  cn_tb_sem_if sem_if (
      .clk  (clock_if.clk),
      .rst_n(clock_if.rst_n)
  );

  // ==========================================================================
  // DEVICE UNDER TEST
  // ==========================================================================
  cn_top u_dut (
      .clk           (clock_if.clk),
      .rst_n         (clock_if.rst_n),
      .instance_id   (instance_id),
      .s_axil_awvalid(axil_if.aw_valid),
      .s_axil_awready(axil_if.aw_ready),
      .s_axil_awaddr (axil_if.aw_addr),
      .s_axil_wvalid (axil_if.w_valid),
      .s_axil_wready (axil_if.w_ready),
      .s_axil_wdata  (axil_if.w_data),
      .s_axil_wstrb  (axil_if.w_strb),
      .s_axil_bvalid (axil_if.b_valid),
      .s_axil_bready (axil_if.b_ready),
      .s_axil_bresp  (axil_if.b_resp),
      .s_axil_arvalid(axil_if.ar_valid),
      .s_axil_arready(axil_if.ar_ready),
      .s_axil_araddr (axil_if.ar_addr),
      .s_axil_rvalid (axil_if.r_valid),
      .s_axil_rready (axil_if.r_ready),
      .s_axil_rdata  (axil_if.r_data),
      .s_axil_rresp  (axil_if.r_resp),
      .m_axi_arvalid (axi_if.ar_valid),
      .m_axi_arready (axi_if.ar_ready),
      .m_axi_arid    (axi_if.ar_id),
      .m_axi_araddr  (axi_if.ar_addr),
      .m_axi_arlen   (axi_if.ar_len),
      .m_axi_arsize  (axi_if.ar_size),
      .m_axi_arburst (axi_if.ar_burst),
      .m_axi_rvalid  (axi_if.r_valid),
      .m_axi_rready  (axi_if.r_ready),
      .m_axi_rid     (axi_if.r_id),
      .m_axi_rdata   (axi_if.r_data),
      .m_axi_rresp   (axi_if.r_resp),
      .m_axi_rlast   (axi_if.r_last),
      .m_axi_awvalid (axi_if.aw_valid),
      .m_axi_awready (axi_if.aw_ready),
      .m_axi_awid    (axi_if.aw_id),
      .m_axi_awaddr  (axi_if.aw_addr),
      .m_axi_awlen   (axi_if.aw_len),
      .m_axi_awsize  (axi_if.aw_size),
      .m_axi_awburst (axi_if.aw_burst),
      .m_axi_wvalid  (axi_if.w_valid),
      .m_axi_wready  (axi_if.w_ready),
      .m_axi_wdata   (axi_if.w_data),
      .m_axi_wstrb   (axi_if.w_strb),
      .m_axi_wlast   (axi_if.w_last),
      .m_axi_bvalid  (axi_if.b_valid),
      .m_axi_bready  (axi_if.b_ready),
      .m_axi_bid     (axi_if.b_id),
      .m_axi_bresp   (axi_if.b_resp),
      .irq           (axil_if.irq),
      .sem_tx_valid  (sem_if.tx_valid),
      .sem_tx_ready  (sem_if.tx_ready),
      .sem_tx_dest   (sem_if.tx_dest),
      .sem_tx_index  (sem_if.tx_index),
      .sem_rx_valid  (sem_if.rx_valid),
      .sem_rx_ready  (sem_if.rx_ready),
      .sem_rx_src    (sem_if.rx_src),
      .sem_rx_index  (sem_if.rx_index)
  );

  bind cn_top cn_tb_port_checker u_tb_port_checker (.*);

  // ==========================================================================
  // MODELS AND SCRIPT
  // ==========================================================================
  cn_tb_dram   dram;
  cn_tb_host   host;
  cn_tb_peer   peer;
  cn_tb_script script;

  initial begin
    int unsigned seed;
    int unsigned value;
    string case_dir;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("instance_id=%d", value)) value = 1;
    instance_id = 2'(value);
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd20_000_000;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = ".";

    dram = new(axi_if);
    points = new(dram);
    host = new(axil_if);
    peer = new(sem_if);
    if ($value$plusargs("lat_min=%d", value)) dram.latency_min = value;
    if ($value$plusargs("lat_max=%d", value)) dram.latency_max = value;
    if (dram.latency_max < dram.latency_min) dram.latency_max = dram.latency_min;
    if ($value$plusargs("backpressure=%d", value)) dram.backpressure = value > 99 ? 99 : value;
    if ($value$plusargs("backpressure_r=%d", value)) dram.r_backpressure = value > 99 ? 99 : value;
    script = new(clock_if, dram, host, peer, case_dir, instance_id);
    $display("case %s, seed %0d, instance %0d", case_dir, seed, instance_id);

    fork
      dram.run();
      peer.run();
      script.run();
    join_none
  end

endmodule
