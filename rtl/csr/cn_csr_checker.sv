// Handshake and reset assertions for cn_csr, attached with bind.
module cn_csr_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        aw_valid,
    input logic        aw_ready,
    input logic        w_valid,
    input logic        w_ready,
    input logic        b_valid,
    input logic        b_ready,
    input logic [ 1:0] b_resp,
    input logic        ar_valid,
    input logic        ar_ready,
    input logic        r_valid,
    input logic        r_ready,
    input logic [31:0] r_data,
    input logic [ 1:0] r_resp,
    input logic        sem_tx_valid,
    input logic        sem_tx_ready,
    input logic [ 1:0] sem_tx_dest,
    input logic [ 3:0] sem_tx_index,
    input logic        sem_rx_ready,
    input logic        irq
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

endmodule
