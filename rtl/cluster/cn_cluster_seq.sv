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
    input cn_mac_mode_e                   mac_mode,
    input logic                           elementwise,

    // OPERAND STATUS
    input logic [PES-1:0] iact_held,
    input logic [PES-1:0] wgt_held,
    input logic           drain_pop,  // the drain took one step from the PE drain queues

    // ISSUE
    output logic                     issue,
    output logic [IACT_OFFSET_W-1:0] iact_offset,   // includes the release in flight
    output logic [ WGT_OFFSET_W-1:0] wgt_offset,
    output logic [    RELEASE_W-1:0] iact_release,  // release of the step issued last cycle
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
    output logic                   write_high,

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
  localparam int unsigned STEP_WORDS_MAX = 2;  // an INT4 drain step pushes two words
  localparam int unsigned PENDING_W = $clog2(DRAIN_DEPTH + STEP_WORDS_MAX + 1);
  localparam int unsigned LEVEL_COUNT_W = $bits(level[0].count_m1);
  localparam int unsigned FLOAT_EXTRA = 3;  // FP32 add stages beyond the integer accumulate
  localparam int unsigned IACT_ADDR_W = IACT_OFFSET_W - 1;
  localparam int unsigned WGT_ADDR_W = WGT_OFFSET_W - 1;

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
  step_t [FLOAT_EXTRA-1:0] float_q;
  logic wide;
  logic float_mode;
  logic [PSUM_ADDR_W-1:0] entry_mask;
  logic pace_hold;
  logic float_busy;
  logic [1:0] drain_words;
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
  logic [RELEASE_W-1:0] iact_step_release;
  logic [RELEASE_W-1:0] wgt_step_release;
  logic [RELEASE_W-1:0] iact_release_q;
  logic [RELEASE_W-1:0] wgt_release_q;
  logic [IACT_OFFSET_W-1:0] iact_low_sum;
  logic [WGT_OFFSET_W-1:0] wgt_low_sum;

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
  // The register files apply a release one cycle after its step issues, so
  // the offsets presented to them add the release still in flight.
  // Offsets beyond the register file saturate at its depth, which is never
  // held, so a mapping that reads past its data stalls into the watchdog.
  assign iact_entry = address[OUT_IACT][ADDR_W-1:BYTE_SEL_W];
  assign iact_low_sum = {1'b0, iact_entry[IACT_ADDR_W-1:0]} + {1'b0, iact_release_q[IACT_ADDR_W-1:0]};
  assign wgt_low_sum = {1'b0, address[OUT_WGT][WGT_ADDR_W-1:0]} + {1'b0, wgt_release_q[WGT_ADDR_W-1:0]};
  // The releases compare with the depths at 32 bits, because a depth of 512
  // cast to the release width is zero and would saturate every offset.
  assign iact_offset = (iact_entry >= IACT_ENTRY_W'(IACT_DEPTH) || 32'(iact_release_q) >= IACT_DEPTH)
      ? IACT_OFFSET_W'(IACT_DEPTH) : iact_low_sum;
  assign wgt_offset = (address[OUT_WGT] >= ADDR_W'(WGT_DEPTH) || 32'(wgt_release_q) >= WGT_DEPTH)
      ? WGT_OFFSET_W'(WGT_DEPTH) : wgt_low_sum;

  always_comb begin
    head.valid = nest_valid;
    head.byte_sel = address[OUT_IACT][BYTE_SEL_W-1:0];
    head.entry = address[OUT_PSUM][PSUM_ADDR_W-1:0] & entry_mask;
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

  assign iact_step_release = (iact_level_release[0] + iact_level_release[1]) + (iact_level_release[2]
      + iact_level_release[3]) + (iact_level_release[4] + iact_level_release[5]);
  assign wgt_step_release = (wgt_level_release[0] + wgt_level_release[1]) + (wgt_level_release[2]
      + wgt_level_release[3]) + (wgt_level_release[4] + wgt_level_release[5]);

  // MAC MODE
  // INT4 broadcast entries are file word pairs, so entries compare modulo 8.
  assign wide = mac_mode == MAC_INT4W && !elementwise;
  assign float_mode = mac_mode == MAC_E4M3 || mac_mode == MAC_E5M2;
  assign entry_mask = wide ? {1'b0, {(PSUM_ADDR_W - 1) {1'b1}}} : '1;
  assign drain_words = wide ? 2'd2 : 2'd1;

  // An FP8 step holds the multipliers for two cycles, and an INT4 drain step
  // leaves a free write-back cycle for its second word.
  assign pace_hold = read_q.valid && (float_mode || (wide && read_q.drain));

  // The release is registered so that the issue decision, which ANDs the
  // held flags of every PE, does not also drive the count adders of every
  // register file in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      iact_release_q <= '0;
      wgt_release_q  <= '0;
    end else begin
      iact_release_q <= issue ? iact_step_release : '0;
      wgt_release_q  <= issue ? wgt_step_release : '0;
    end
  end

  assign iact_release = iact_release_q;
  assign wgt_release = wgt_release_q;

  // STALLS
  // The psum entry is read in the multiply stage and written back two cycles
  // later, or five in FP8, so a step stalls on an entry held by an older step
  // that writes at or after its read. An init step does not read the entry
  // and never stalls.
  assign operands_held = &(iact_held | ~pe_enable) && &(wgt_held | ~pe_enable);
  assign psum_hazard = !head.init && ((read_q.valid && read_q.entry == head.entry)
      || (mul_q.valid && mul_q.entry == head.entry)
      || (float_mode && acc_q.valid && acc_q.entry == head.entry)
      || (float_mode && float_q[0].valid && float_q[0].entry == head.entry)
      || (float_mode && float_q[1].valid && float_q[1].entry == head.entry));
  assign drain_room = !head.drain || drain_pending + PENDING_W'(drain_words) <= PENDING_W'(DRAIN_DEPTH);
  assign issue = nest_valid && operands_held && !psum_hazard && drain_room && !pace_hold;

  // STEP PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_q     <= '0;
      mul_q      <= '0;
      acc_q      <= '0;
      float_q    <= '0;
      write_q    <= '0;
      write_high <= 1'b0;
    end else begin
      read_q     <= issue ? head : '0;
      mul_q      <= read_q;
      acc_q      <= mul_q;
      float_q    <= {float_q[FLOAT_EXTRA-2:0], float_mode ? acc_q : '0};
      write_q    <= float_mode ? float_q[FLOAT_EXTRA-1] : acc_q;
      write_high <= wide && write_q.valid && write_q.drain;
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
  assign write_drain = (write_q.valid && write_q.drain) || write_high;

  // DRAIN SPACE
  // Counts drain steps issued and not yet taken from the PE drain queues, so
  // a queue push never finds the queue full. The count has room for the
  // depth plus the words of one more step, so the room compare cannot wrap
  // at a small depth.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      drain_pending <= '0;
    end else begin
      drain_pending <= drain_pending + (issue && head.drain ? PENDING_W'(drain_words) : '0) - PENDING_W'(drain_pop);
    end
  end

  assign busy = nest_valid;
  assign stall_input = nest_valid && !operands_held;
  assign stall_drain = nest_valid && operands_held && !pace_hold && !issue;

  always_comb begin
    float_busy = 1'b0;
    for (int s = 0; s < FLOAT_EXTRA; s++) float_busy |= float_q[s].valid;
  end

  assign pipe_empty = !(read_q.valid || mul_q.valid || acc_q.valid || float_busy || write_q.valid || write_high)
      && drain_pending == '0;

  // WALK END
  // The walk ends when the final step issues and the nest drops its valid.
  logic unused_final;
  assign unused_final = final_step;

endmodule
