// Early load commit of a preempting layer while the layer that gave way ends.
module cn_cmd_early
  import cn_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 open,           // old context gave way and its discarded reads are back
    input  logic [RING_ID_W-1:0] old_ring,
    input  logic                 old_ended,      // pulse, its tile, stores and save no longer need the GLB
    input  logic                 old_faulted,
    // entry from the front end
    input  logic                 entry_ready,
    input  logic [RING_ID_W-1:0] entry_ring,
    input  logic                 entry_layer,    // a layer that passed its checks
    input  logic                 entry_restore,  // a resume with saved psums
    input  logic                 entry_accept,
    // load port
    input  logic                 job_valid,
    input  logic                 load_idle,
    input  logic                 load_discard,
    output logic                 start,          // pulse, commit the load group of the entry
    output logic                 active,         // the load pointer belongs to the entry
    output logic [RING_ID_W-1:0] ring,
    output logic                 issue,          // its prologue may be issued
    output logic                 issue_tiles,    // its tile loads may be issued
    output logic                 discard,        // pulse, drop its loads
    output logic                 taken,          // pulse with entry_accept, the entry keeps its loads
    output logic                 busy,           // its loads are being dropped
    output logic [NUM_RINGS-1:0] write_hold
);

  localparam int unsigned KILL_CYCLES = 2;  // discard pulse to the job marks in the DMA

  logic       restore;  // tile loads follow the restore, after the entry is taken
  logic       held;
  logic       cancel;
  logic       cancel_pending;
  logic [1:0] kill_wait;

  // START
  assign start = open && !active && !cancel_pending && kill_wait == '0 && !held && load_idle && !load_discard &&
      !job_valid && entry_ready && entry_layer && entry_ring < old_ring;

  assign taken = active && entry_accept && !cancel && !cancel_pending;

  // CANCEL
  // A dropped entry or a fault of the old context drops the loads. The hold
  // stays on until the DMA has marked them, so no row reaches the GLB.
  assign cancel = active && (!entry_ready || entry_ring != ring || old_faulted);
  assign discard = (cancel || cancel_pending) && !job_valid;
  assign busy = cancel || cancel_pending;
  assign issue = active && !cancel && !cancel_pending;
  assign issue_tiles = issue && !restore;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active         <= 1'b0;
      ring           <= '0;
      restore        <= 1'b0;
      held           <= 1'b0;
      cancel_pending <= 1'b0;
      kill_wait      <= '0;
    end else begin
      if (kill_wait != '0) kill_wait <= kill_wait - 1'b1;
      if (kill_wait == 2'd1) held <= 1'b0;

      if (start) begin
        active  <= 1'b1;
        ring    <= entry_ring;
        restore <= entry_restore;
        held    <= 1'b1;
      end else if (discard) begin
        active         <= 1'b0;
        cancel_pending <= 1'b0;
        kill_wait      <= 2'(KILL_CYCLES);
      end else if (cancel) begin
        cancel_pending <= 1'b1;
      end else if (taken) begin
        active <= 1'b0;
      end

      if (old_ended && !discard && !cancel_pending) held <= 1'b0;
    end
  end

  always_comb begin
    write_hold = '0;
    write_hold[ring] = held;
  end

endmodule
