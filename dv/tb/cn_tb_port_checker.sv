// Port protocol checks of the instance, bound to cn_top.
module cn_tb_port_checker (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] instance_id,
    input logic         s_axil_awvalid,
    input logic         s_axil_awready,
    input logic [ 11:0] s_axil_awaddr,
    input logic         s_axil_wvalid,
    input logic         s_axil_wready,
    input logic [ 31:0] s_axil_wdata,
    input logic [  3:0] s_axil_wstrb,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_arvalid,
    input logic         s_axil_arready,
    input logic [ 11:0] s_axil_araddr,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [ 31:0] s_axil_rdata,
    input logic [  1:0] s_axil_rresp,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  5:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  5:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  5:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  5:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         irq,
    input logic         sem_tx_valid,
    input logic         sem_tx_ready,
    input logic [  1:0] sem_tx_dest,
    input logic [  3:0] sem_tx_index,
    input logic         sem_rx_valid,
    input logic         sem_rx_ready,
    input logic [  1:0] sem_rx_src,
    input logic [  3:0] sem_rx_index
);
  import cn_tb_pkg::fail;

  // Inputs the checks below do not read.
  logic unused;
  assign unused = ^{instance_id, s_axil_awaddr, s_axil_wdata, s_axil_wstrb, s_axil_araddr, m_axi_rid, m_axi_rdata,
                    m_axi_rresp, m_axi_rlast, m_axi_bid, m_axi_bresp};

  // ==========================================================================
  // RESET
  // ==========================================================================
  // Outputs are checked from the second cycle of a reset on, because a
  // synchronous reset takes effect at the first rising edge that sees it.
  logic in_reset;
  assign in_reset = !rst_n;

  assert property (@(posedge clk) in_reset |=> rst_n || !(s_axil_awready || s_axil_wready || s_axil_arready))
  else fail("AXI4-Lite ready high during reset");

  assert property (@(posedge clk) in_reset |=> rst_n || !(s_axil_bvalid || s_axil_rvalid))
  else fail("AXI4-Lite response valid during reset");

  assert property (@(posedge clk) in_reset |=> rst_n || !(m_axi_arvalid || m_axi_awvalid || m_axi_wvalid))
  else fail("AXI4 master valid during reset");

  assert property (@(posedge clk) in_reset |=> rst_n || !(sem_tx_valid || sem_rx_ready || irq))
  else fail("semaphore port or irq active during reset");

  // ==========================================================================
  // AXI4-LITE SLAVE
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else fail("BVALID dropped or BRESP changed before BREADY");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else fail("RVALID dropped or R payload changed before RREADY");

  // One write and one read in flight at a time, as the host issues them.
  logic write_address_seen;
  logic write_data_seen;
  logic read_address_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_address_seen <= 1'b0;
      write_data_seen <= 1'b0;
      read_address_seen <= 1'b0;
    end else begin
      write_address_seen <= (write_address_seen && !(s_axil_bvalid && s_axil_bready)) ||
          (s_axil_awvalid && s_axil_awready);
      write_data_seen <= (write_data_seen && !(s_axil_bvalid && s_axil_bready)) || (s_axil_wvalid && s_axil_wready);
      read_address_seen <= (read_address_seen && !(s_axil_rvalid && s_axil_rready)) ||
          (s_axil_arvalid && s_axil_arready);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> write_address_seen && write_data_seen)
  else fail("AXI4-Lite BVALID before both AW and W were accepted");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> read_address_seen)
  else fail("AXI4-Lite RVALID before AR was accepted");

  // ==========================================================================
  // AXI4 MASTER
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else fail("ARVALID dropped or AR payload changed before ARREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else fail("AWVALID dropped or AW payload changed before AWREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else fail("WVALID dropped or W payload changed before WREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid)
  else fail("memory model dropped RVALID before RREADY");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid)
  else fail("memory model dropped BVALID before BREADY");

  // ==========================================================================
  // SEMAPHORE LINKS
  // ==========================================================================
  assert property (@(posedge clk) disable iff (!rst_n) sem_tx_valid && !sem_tx_ready |=> sem_tx_valid && $stable(
      {sem_tx_dest, sem_tx_index}
  ))
  else fail("sem_tx_valid dropped or payload changed before sem_tx_ready");

  assert property (@(posedge clk) disable iff (!rst_n) sem_rx_valid && !sem_rx_ready |=> sem_rx_valid && $stable(
      {sem_rx_src, sem_rx_index}
  ))
  else fail("peer dropped sem_rx_valid or changed its payload before sem_rx_ready");

endmodule
