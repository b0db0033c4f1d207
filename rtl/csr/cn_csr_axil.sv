// AXI4-Lite write and read channels of the register file.
module cn_csr_axil
  import cn_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           cn_axil_if.slave                   axil,
    input  logic                              write_stall,   // hold the write in its buffers
    input  logic                              write_mapped,
    input  logic                              read_mapped,
    input  logic            [AXIL_DATA_W-1:0] read_value,
    output logic                              write_fire,    // pulse, the held write executes
    output logic            [AXIL_ADDR_W-3:0] aw_index,
    output logic                              aw_aligned,
    output logic            [AXIL_DATA_W-1:0] w_data,
    output logic            [            3:0] w_strb,
    output logic            [AXIL_DATA_W-1:0] write_mask,
    output logic                              read_fire,     // pulse, the held read executes
    output logic            [AXIL_ADDR_W-3:0] ar_index,
    output logic                              ar_aligned
);

  // ==========================================================================
  // AXI4-LITE WRITE CHANNEL
  // ==========================================================================
  logic aw_held;
  logic w_held;
  logic b_pending;

  assign axil.aw_ready = rst_n && !aw_held;
  assign axil.w_ready  = rst_n && !w_held;
  assign write_fire    = aw_held && w_held && !b_pending && !write_stall;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held    <= 1'b0;
      aw_index   <= '0;
      aw_aligned <= 1'b0;
      w_held     <= 1'b0;
      w_data     <= '0;
      w_strb     <= '0;
    end else begin
      if (axil.aw_valid && axil.aw_ready) begin
        aw_held    <= 1'b1;
        aw_index   <= axil.aw_addr[AXIL_ADDR_W-1:2];
        aw_aligned <= axil.aw_addr[1:0] == 2'b00;
      end else if (write_fire) begin
        aw_held <= 1'b0;
      end

      if (axil.w_valid && axil.w_ready) begin
        w_held <= 1'b1;
        w_data <= axil.w_data;
        w_strb <= axil.w_strb;
      end else if (write_fire) begin
        w_held <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) write_mask[8*b+:8] = {8{w_strb[b]}};
  end

  // write response
  // Response valids are also gated with rst_n so that they drop in the first cycle of a reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_pending   <= 1'b0;
      axil.b_resp <= AXI_RESP_OKAY;
    end else if (write_fire) begin
      b_pending   <= 1'b1;
      axil.b_resp <= write_mapped ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end else if (axil.b_ready) begin
      b_pending <= 1'b0;
    end
  end

  assign axil.b_valid = b_pending && rst_n;

  // ==========================================================================
  // AXI4-LITE READ CHANNEL
  // ==========================================================================
  logic ar_held;
  logic r_pending;

  assign axil.ar_ready = rst_n && !ar_held;

  // A write that executes in this cycle holds the read back one cycle, so a
  // read and a write accepted together are handled write first.
  assign read_fire     = ar_held && !r_pending && !write_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held    <= 1'b0;
      ar_index   <= '0;
      ar_aligned <= 1'b0;
    end else if (axil.ar_valid && axil.ar_ready) begin
      ar_held    <= 1'b1;
      ar_index   <= axil.ar_addr[AXIL_ADDR_W-1:2];
      ar_aligned <= axil.ar_addr[1:0] == 2'b00;
    end else if (read_fire) begin
      ar_held <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_pending   <= 1'b0;
      axil.r_data <= '0;
      axil.r_resp <= AXI_RESP_OKAY;
    end else if (read_fire) begin
      r_pending   <= 1'b1;
      axil.r_data <= read_mapped ? read_value : '0;
      axil.r_resp <= read_mapped ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
    end else if (axil.r_ready) begin
      r_pending <= 1'b0;
    end
  end

  assign axil.r_valid = r_pending && rst_n;

endmodule
