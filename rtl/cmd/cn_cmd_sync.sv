// SIGNAL, WAIT and FENCE entries: semaphore requests and the end of the entry.
module cn_cmd_sync
  import cn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic take,  // pulse, the sequencer takes an entry
    input cn_entry_type_e entry_type,
    // bits [3:2] of entry word 3 are reserved
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [15:0] entry_sem,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic sync_state,
    input logic ring_acked,  // every write of the ring has its B response
    input logic store_queue_empty,
    input logic [NUM_SEMS-1:0] sem_faulted,
    output logic sem_signal_valid,
    output logic [1:0] sem_signal_dest,
    output logic [3:0] sem_signal_index,
    input logic sem_signal_ready,
    output logic sem_take_valid,
    output logic [3:0] sem_take_index,
    output logic [7:0] sem_take_count,
    input logic sem_take_done,
    output logic [3:0] wait_index,
    output logic [7:0] wait_count,
    output logic parked,  // the WAIT found its count short
    output logic fault,  // the WAIT names a faulted semaphore
    output logic done  // the entry ends in this cycle of sync_state
);

  cn_entry_type_e       kind;
  logic           [1:0] sem_dest;
  logic           [3:0] sem_index;
  logic           [7:0] sem_count;
  logic                 sync_ready;  // earlier writes of the ring acknowledged

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind      <= ENTRY_NOP;
      sem_dest  <= '0;
      sem_index <= '0;
      sem_count <= '0;
      parked    <= 1'b0;
    end else if (take) begin
      kind      <= entry_type;
      sem_dest  <= entry_sem[1:0];
      sem_index <= entry_sem[7:4];
      sem_count <= entry_sem[15:8];
      parked    <= 1'b0;
    end else if (sem_take_valid && !sem_take_done) begin
      parked <= 1'b1;
    end
  end

  // SEMAPHORE REQUESTS
  assign sync_ready       = ring_acked && store_queue_empty;
  assign sem_signal_valid = sync_state && kind == ENTRY_SIGNAL && sync_ready;
  assign sem_signal_dest  = sem_dest;
  assign sem_signal_index = sem_index;
  assign sem_take_valid   = sync_state && kind == ENTRY_WAIT && !sem_faulted[sem_index];
  assign sem_take_index   = sem_index;
  assign sem_take_count   = sem_count;
  assign wait_index       = sem_index;
  assign wait_count       = sem_count;
  assign fault            = sync_state && kind == ENTRY_WAIT && sem_faulted[sem_index];

  // ENTRY END
  // A FENCE ends at once, because no entry of a ring is taken while a write
  // of that ring still lacks its B response.
  assign done             = kind != ENTRY_SIGNAL || sem_signal_ready;

endmodule
