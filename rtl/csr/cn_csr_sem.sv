// Semaphore counters and the semaphore transmit port.
module cn_csr_sem
  import cn_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic              [         1:0]      instance_id,
    input  logic                                  host_signal,  // SEM_SIGNAL write
    input  logic              [         1:0]      host_dest,
    input  logic              [         3:0]      host_index,
    input  logic              [NUM_SEMS-1:0]      host_clear,   // SEM_CLEAR write mask
    input  logic                                  cmd_signal,   // SIGNAL entry, held until ready
    input  logic              [         1:0]      cmd_dest,
    input  logic              [         3:0]      cmd_index,
    output logic                                  cmd_ready,
    input  logic                                  take_valid,   // WAIT entry
    input  logic              [         3:0]      take_index,
    input  logic              [         7:0]      take_count,
    output logic                                  take_done,
           cn_sem_if.sender                       sem_tx,
           cn_sem_if.receiver                     sem_rx,
    output logic                                  tx_busy,
    output logic              [NUM_SEMS-1:0][7:0] count,
    output logic              [NUM_SEMS-1:0]      faulted,
    output logic                                  fault         // pulse, an increment overflowed
);

  localparam logic [7:0] COUNT_MAX = 8'hFF;

  logic                host_local;
  logic                host_remote;
  logic                cmd_local;
  logic                cmd_remote;
  logic                tx_pending;
  logic [NUM_SEMS-1:0] overflow;

  assign host_local   = host_signal && host_dest == instance_id;
  assign host_remote  = host_signal && !host_local;
  assign sem_rx.ready = rst_n;
  assign tx_busy      = tx_pending;

  // COMMAND PROCESSOR REQUESTS
  // The host takes the transmit register first, so a SIGNAL entry waits while a host signal is offered.
  assign cmd_ready  = cmd_signal && (cmd_dest == instance_id || (!tx_pending && !host_remote));
  assign cmd_local  = cmd_ready && cmd_dest == instance_id;
  assign cmd_remote = cmd_ready && cmd_dest != instance_id;
  assign take_done  = take_valid && !host_clear[take_index] && !faulted[take_index] &&
      count[take_index] >= take_count;

  // TRANSMIT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_pending         <= 1'b0;
      sem_tx.instance_id <= '0;
      sem_tx.index       <= '0;
    end else if (host_remote) begin
      tx_pending         <= 1'b1;
      sem_tx.instance_id <= host_dest;
      sem_tx.index       <= host_index;
    end else if (cmd_remote) begin
      tx_pending         <= 1'b1;
      sem_tx.instance_id <= cmd_dest;
      sem_tx.index       <= cmd_index;
    end else if (sem_tx.ready) begin
      tx_pending <= 1'b0;
    end
  end

  assign sem_tx.valid = tx_pending && rst_n;

  // COUNTERS
  // A clear and a port increment in one cycle leave the count at that increment.
  for (genvar i = 0; i < NUM_SEMS; i++) begin : g_sem
    logic [1:0] increments;
    logic [7:0] taken;
    logic [8:0] sum;

    assign increments = 2'(sem_rx.valid && sem_rx.index == 4'(i)) + 2'(host_local && host_index == 4'(i)) +
        2'(cmd_local && cmd_index == 4'(i));
    assign taken = (take_done && take_index == 4'(i)) ? take_count : 8'd0;
    assign sum = (host_clear[i] ? 9'd0 : {1'b0, count[i] - taken}) + 9'(increments);
    assign overflow[i] = sum > 9'(COUNT_MAX);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count[i]   <= '0;
        faulted[i] <= 1'b0;
      end else begin
        count[i]   <= overflow[i] ? COUNT_MAX : sum[7:0];
        faulted[i] <= (faulted[i] && !host_clear[i]) || overflow[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) fault <= 1'b0;
    else fault <= |overflow;
  end

endmodule
