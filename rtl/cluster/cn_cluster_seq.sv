// Six-level step sequencer of a PE cluster with operand, psum and drain-space stalls.
module cn_cluster_seq
  import cn_pkg::*;
#(
    parameter  int unsigned PES           = PES_PER_CLUSTER,
    parameter  int unsigned IACT_DEPTH    = IACT_RF_DEPTH,
    parameter  int unsigned WGT_DEPTH     = WGT_RF_DEPTH,
    parameter  int unsigned PSUM_DEPTH    = PSUM_RF_DEPTH,
    parameter  int unsigned DRAIN_DEPTH   = 4,
    parameter  int unsigned RELEASE_W     = 9,
    localparam int unsigned IACT_OFFSET_W = $clog2(IACT_DEPTH) + 1,
    localparam int unsigned WGT_OFFSET_W  = $clog2(WGT_DEPTH) + 1,
    localparam int unsigned PSUM_ADDR_W   = $clog2(PSUM_DEPTH),
    localparam int unsigned BYTE_SEL_W    = $clog2(NOC_ENTRY_W / 8)
) (
    input logic clk,
    input logic rst_n,

    input cn_seq_level_t [SEQ_LEVELS-1:0] level,
    input logic          [       PES-1:0] pe_enable,
    input logic                           start,
    input logic                           clear,

    // OPERAND STATUS
    input logic [PES-1:0] iact_held,
    input logic [PES-1:0] wgt_held,
    input logic           drain_pop,  // the drain took one step from the PE drain queues

    // ISSUE
    output logic                     issue,
    output logic [IACT_OFFSET_W-1:0] iact_offset,
    output logic [ WGT_OFFSET_W-1:0] wgt_offset,
    output logic [    RELEASE_W-1:0] iact_release,
    output logic [    RELEASE_W-1:0] wgt_release,

    // PIPELINE CONTROL
    output logic                   read_valid,
    output logic                   mul_valid,
    output logic [ BYTE_SEL_W-1:0] mul_byte,
    output logic [PSUM_ADDR_W-1:0] mul_entry,
    output logic                   acc_valid,
    output logic                   acc_init,
    output logic                   write_valid,
    output logic [PSUM_ADDR_W-1:0] write_entry,
    output logic                   write_drain,

    // STATUS
    output logic busy,
    output logic pipe_empty,
    output logic stall_input,  // a step waits for an operand
    output logic stall_drain   // a step has its operands but waits for drain space or a psum entry
);

  localparam int unsigned ADDR_W = 16;
  localparam int unsigned OUT_IACT = 0;
  localparam int unsigned OUT_WGT = 1;
  localparam int unsigned OUT_PSUM = 2;
  localparam int unsigned OUTPUTS = 3;
  localparam int unsigned IACT_ENTRY_W = ADDR_W - BYTE_SEL_W;
  localparam int unsigned PENDING_W = $clog2(DRAIN_DEPTH + 1);
  localparam int unsigned LEVEL_COUNT_W = $bits(level[0].count_m1);

  typedef struct packed {
    logic                   valid;
    logic [BYTE_SEL_W-1:0]  byte_sel;
    logic [PSUM_ADDR_W-1:0] entry;
    logic                   init;
    logic                   drain;
  } step_t;

  logic [SEQ_LEVELS-1:0][LEVEL_COUNT_W-1:0] count_m1;
  logic [OUTPUTS-1:0][SEQ_LEVELS-1:0][ADDR_W-1:0] stride;
  logic [OUTPUTS-1:0][ADDR_W-1:0] base;
  logic nest_valid;
  logic [OUTPUTS-1:0][ADDR_W-1:0] address;
  logic [SEQ_LEVELS-1:0] at_first;
  logic [SEQ_LEVELS-1:0] at_last;
  logic [SEQ_LEVELS-1:0] completes;
  logic final_step;
  logic [SEQ_LEVELS-1:0] reduce;
  logic [IACT_ENTRY_W-1:0] iact_entry;
  step_t head;
  step_t read_q;
  step_t mul_q;
  step_t acc_q;
  // Byte select and init are dead by write-back.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t write_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic operands_held;
  logic psum_hazard;
  logic drain_room;
  logic [PENDING_W-1:0] drain_pending;
  logic [SEQ_LEVELS-1:0][RELEASE_W-1:0] iact_level_release;
  logic [SEQ_LEVELS-1:0][RELEASE_W-1:0] wgt_level_release;

  // LOOP NEST
  always_comb begin
    base = '0;
    for (int k = 0; k < SEQ_LEVELS; k++) begin
      count_m1[k] = level[k].count_m1;
      reduce[k] = level[k].reduce;
      stride[OUT_IACT][k] = ADDR_W'(level[k].iact_stride);
      stride[OUT_WGT][k] = ADDR_W'(level[k].wgt_stride);
      stride[OUT_PSUM][k] = ADDR_W'(level[k].psum_stride);
    end
  end

  cn_loop_nest #(
      .LEVELS (SEQ_LEVELS),
      .COUNT_W(LEVEL_COUNT_W),
      .OUTPUTS(OUTPUTS),
      .WIDTH  (ADDR_W)
  ) u_nest (
      .clk       (clk),
      .rst_n     (rst_n),
      .count_m1  (count_m1),
      .base      (base),
      .stride    (stride),
      .start     (start),
      .advance   (issue),
      .clear     (clear),
      .valid     (nest_valid),
      .value     (address),
      .at_first  (at_first),
      .at_last   (at_last),
      .completes (completes),
      .final_step(final_step)
  );

  // STEP FIELDS
  // Offsets beyond the register file saturate at its depth, which is never
  // held, so a mapping that reads past its data stalls into the watchdog.
  assign iact_entry = address[OUT_IACT][ADDR_W-1:BYTE_SEL_W];
  assign iact_offset = (iact_entry >= IACT_ENTRY_W'(IACT_DEPTH)) ? IACT_OFFSET_W'(IACT_DEPTH)
      : iact_entry[IACT_OFFSET_W-1:0];
  assign wgt_offset = (address[OUT_WGT] >= ADDR_W'(WGT_DEPTH)) ? WGT_OFFSET_W'(WGT_DEPTH)
      : address[OUT_WGT][WGT_OFFSET_W-1:0];

  always_comb begin
    head.valid = nest_valid;
    head.byte_sel = address[OUT_IACT][BYTE_SEL_W-1:0];
    head.entry = address[OUT_PSUM][PSUM_ADDR_W-1:0];
    head.init = &(at_first | ~reduce);
    head.drain = &(at_last | ~reduce);
  end

  // RELEASES
  // The six release counts are summed as a balanced tree to keep the issue
  // path short.
  always_comb begin
    for (int k = 0; k < SEQ_LEVELS; k++) begin
      iact_level_release[k] = completes[k] ? RELEASE_W'(level[k].iact_release) : '0;
      wgt_level_release[k]  = completes[k] ? RELEASE_W'(level[k].wgt_release) : '0;
    end
  end

  assign iact_release = (iact_level_release[0] + iact_level_release[1]) + (iact_level_release[2]
      + iact_level_release[3]) + (iact_level_release[4] + iact_level_release[5]);
  assign wgt_release = (wgt_level_release[0] + wgt_level_release[1]) + (wgt_level_release[2]
      + wgt_level_release[3]) + (wgt_level_release[4] + wgt_level_release[5]);

  // STALLS
  // The psum entry is read in the multiply stage and written back two cycles
  // later, so a step stalls on an entry held by either of the two older
  // steps. An init step does not read the entry and never stalls.
  assign operands_held = &(iact_held | ~pe_enable) && &(wgt_held | ~pe_enable);
  assign psum_hazard = !head.init && ((read_q.valid && read_q.entry == head.entry)
      || (mul_q.valid && mul_q.entry == head.entry));
  assign drain_room = !head.drain || drain_pending < PENDING_W'(DRAIN_DEPTH);
  assign issue = nest_valid && operands_held && !psum_hazard && drain_room;

  // STEP PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_q  <= '0;
      mul_q   <= '0;
      acc_q   <= '0;
      write_q <= '0;
    end else begin
      read_q  <= issue ? head : '0;
      mul_q   <= read_q;
      acc_q   <= mul_q;
      write_q <= acc_q;
    end
  end

  assign read_valid = read_q.valid;
  assign mul_valid = mul_q.valid;
  assign mul_byte = mul_q.byte_sel;
  assign mul_entry = mul_q.entry;
  assign acc_valid = acc_q.valid;
  assign acc_init = acc_q.init;
  assign write_valid = write_q.valid;
  assign write_entry = write_q.entry;
  assign write_drain = write_q.valid && write_q.drain;

  // DRAIN SPACE
  // Counts drain steps issued and not yet taken from the PE drain queues, so
  // a queue push never finds the queue full.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      drain_pending <= '0;
    end else begin
      drain_pending <= drain_pending + PENDING_W'(issue && head.drain) - PENDING_W'(drain_pop);
    end
  end

  assign busy = nest_valid;
  assign stall_input = nest_valid && !operands_held;
  assign stall_drain = nest_valid && operands_held && !issue;
  assign pipe_empty = !(read_q.valid || mul_q.valid || acc_q.valid || write_q.valid) && drain_pending == '0;

  // WALK END
  // The walk ends when the final step issues and the nest drops its valid.
  logic unused_final;
  assign unused_final = final_step;

endmodule
