// Handshake and reset assertions for cn_csr, attached with bind.
module cn_csr_checker
  import cn_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  aw_valid,
    input logic                                  aw_ready,
    input logic                                  w_valid,
    input logic                                  w_ready,
    input logic                                  b_valid,
    input logic                                  b_ready,
    input logic [           1:0]                 b_resp,
    input logic                                  ar_valid,
    input logic                                  ar_ready,
    input logic                                  r_valid,
    input logic                                  r_ready,
    input logic [          31:0]                 r_data,
    input logic [           1:0]                 r_resp,
    input logic                                  sem_tx_valid,
    input logic                                  sem_tx_ready,
    input logic [           1:0]                 sem_tx_dest,
    input logic [           3:0]                 sem_tx_index,
    input logic                                  sem_rx_ready,
    input logic                                  irq,
    // between the channels, the ring registers and the GLB controls
    input logic                                  write_fire,
    input logic                                  read_fire,
    input logic [ NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_base,
    input logic [ NUM_RINGS-1:0][           3:0] ring_size,
    input logic [ NUM_RINGS-1:0][AXI_ADDR_W-1:0] ring_save,
    input logic [ NUM_RINGS-1:0]                 doorbell,
    input logic [ NUM_RINGS-1:0]                 ring_clear,
    input logic [ECC_CODE_W-1:0]                 inject_mask
);

  // PORTS IN RESET
  assert property (@(posedge clk) !rst_n |-> !aw_ready && !w_ready && !ar_ready && !sem_rx_ready)
  else $error("a slave port accepts during reset");
  assert property (@(posedge clk) !rst_n |-> !b_valid && !r_valid && !sem_tx_valid && !irq)
  else $error("a valid or irq is high during reset");
  assert property (@(posedge clk) rst_n |-> sem_rx_ready)
  else $error("semaphore receive port not ready outside reset");

  // RESPONSES HOLD UNTIL TAKEN
  assert property (@(posedge clk) disable iff (!rst_n) b_valid && !b_ready |=> b_valid && $stable(b_resp))
  else $error("write response dropped or changed before bready");
  assert property (@(posedge clk) disable iff (!rst_n) r_valid && !r_ready |=> r_valid && $stable(
      r_data
  ) && $stable(
      r_resp
  ))
  else $error("read response dropped or changed before rready");
  assert property (@(posedge clk) disable iff (!rst_n) sem_tx_valid && !sem_tx_ready |=> sem_tx_valid && $stable(
      sem_tx_dest
  ) && $stable(
      sem_tx_index
  ))
  else $error("semaphore increment dropped or changed before ready");

  // RESPONSE ACCOUNTING
  // At most one transfer is held and one awaits its response on each channel.
  logic [1:0] writes_open;
  logic [1:0] data_open;
  logic [1:0] reads_open;
  logic       aw_fire;
  logic       w_fire;
  logic       b_fire;
  logic       ar_fire;
  logic       r_fire;

  assign aw_fire = aw_valid && aw_ready;
  assign w_fire  = w_valid && w_ready;
  assign b_fire  = b_valid && b_ready;
  assign ar_fire = ar_valid && ar_ready;
  assign r_fire  = r_valid && r_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_open <= '0;
      data_open   <= '0;
      reads_open  <= '0;
    end else begin
      writes_open <= writes_open + 2'(aw_fire) - 2'(b_fire);
      data_open   <= data_open + 2'(w_fire) - 2'(b_fire);
      reads_open  <= reads_open + 2'(ar_fire) - 2'(r_fire);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> writes_open != '0 && data_open != '0)
  else $error("write response without a write");
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> reads_open != '0)
  else $error("read response without a read");
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 2'd2 && data_open <= 2'd2 && reads_open <= 2'd2)
  else $error("more transfers accepted than the slave can hold");

  // REGISTER ACCESS
  assert property (@(posedge clk) disable iff (!rst_n) !(write_fire && read_fire))
  else $error("a read and a write executed in one cycle");

  // RING REGISTERS
  assert property (@(posedge clk) disable iff (!rst_n) doorbell != '0 || ring_clear != '0 |-> $past(write_fire))
  else $error("doorbell or ring clear without a register write");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({doorbell, ring_clear}))
  else $error("more than one ring pulse from one write");
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    assert property (@(posedge clk) disable iff (!rst_n) ring_size[r] <= 4'(RING_MAX_LOG2))
    else $error("ring %0d size above the largest ring", r);
    assert property (@(posedge clk) disable iff (!rst_n) ring_base[r][4:0] == '0 && ring_save[r][4:0] == '0)
    else $error("ring %0d base or save area not 32-byte aligned", r);
  end

  // ERROR INJECTION
  assert property (@(posedge clk) disable iff (!rst_n) $countones(inject_mask) <= 2)
  else $error("injection flips more than two code bits");

endmodule
