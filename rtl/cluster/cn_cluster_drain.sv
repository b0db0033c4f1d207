// Cluster drain: PE drain queues, group adder tree, psum-in adds and the two-word output.
module cn_cluster_drain
  import cn_pkg::*;
#(
    parameter  int unsigned PES          = PES_PER_CLUSTER,
    parameter  int unsigned DRAIN_DEPTH  = 4,
    localparam int unsigned GROUP_LEVELS = $clog2(PES),
    localparam int unsigned PE_W         = $clog2(PES),
    localparam int unsigned GROUP_W      = $clog2(GROUP_LEVELS + 1),
    localparam int unsigned LANE_W       = PSUM_WORD_W / LANES
) (
    input logic clk,
    input logic rst_n,
    input logic flush,   // drop every word held
    input logic discard, // pop the psum-in buffer unread, returning its credits

    // CONFIGURATION
    input logic [PES-1:0] pe_enable,
    input logic [    2:0] group_log2,
    input logic           float_mode,  // binary32 lanes
    input logic           net_in,      // add the next psum network word
    input logic           glb_in,      // add the next GLB psum word

    // PE WORDS
    input  logic                            push,
    input  logic [PES-1:0][PSUM_WORD_W-1:0] push_data,
    output logic                            step_pop,

    // PSUM NETWORK PORT
    input  logic                   net_valid,
    input  logic [PSUM_WORD_W-1:0] net_data,
    output logic                   net_credit,
    output logic                   net_empty,

    // GLB PSUM READER
    input  logic                   glb_valid,
    input  logic [PSUM_WORD_W-1:0] glb_data,
    output logic                   glb_ready,

    // OUTPUT
    output logic                        out_valid,
    output logic [1:0]                  out_word_valid,
    output logic [1:0][PSUM_WORD_W-1:0] out_data,
    input  logic                        out_ready,
    output logic                        idle
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(DRAIN_DEPTH + 1);
  localparam int unsigned NET_COUNT_W = $clog2(NOC_BUF_DEPTH + 1);
  localparam int unsigned MODE_COPIES = PES + 3;
  localparam logic [PSUM_WORD_W-1:0] FLOAT_IDENTITY = {LANES{32'h8000_0000}};  // -0 in every lane

  function automatic logic [PSUM_WORD_W-1:0] add_lanes(input logic [PSUM_WORD_W-1:0] a,
                                                       input logic [PSUM_WORD_W-1:0] b);
    logic [PSUM_WORD_W-1:0] sum;
    for (int i = 0; i < LANES; i++) sum[i*LANE_W+:LANE_W] = a[i*LANE_W+:LANE_W] + b[i*LANE_W+:LANE_W];
    return sum;
  endfunction

  logic [PES-1:0][PSUM_WORD_W-1:0] queue_head;
  logic [MODE_COPIES-1:0] float_copy;
  logic float_ctrl;
  logic [PES-1:0] float_sel;
  logic [1:0] float_out;
  logic queue_empty;
  logic queue_full;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic [GROUP_W-1:0] group;
  logic [GROUP_LEVELS:0][PES-1:0][PSUM_WORD_W-1:0] level_word;
  // the top level and the words above each level's width are unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUP_LEVELS:0][PES-1:0][PSUM_WORD_W-1:0] level_float_word;  // binary32 words only
  /* verilator lint_on UNUSEDSIGNAL */
  logic [GROUP_LEVELS:0] level_valid;
  logic [GROUP_LEVELS:0] level_ready;  // the next stage takes the word of this level
  logic [GROUP_LEVELS:0] level_in_ready;  // this level takes a word of the level below
  logic [GROUP_LEVELS:0] level_busy;
  logic [PES-1:0][PSUM_WORD_W-1:0] group_word;
  logic group_valid;
  logic [PES-1:0] group_mask;
  logic [PES-1:0] emitted;
  logic [PES-1:0] remaining;
  logic [PES-1:0] remaining_after;
  logic [PE_W-1:0] first_index;
  logic [PE_W-1:0] second_index;
  logic has_first;
  logic has_second;
  logic pair_mode;
  logic emit;
  logic emit_pair;
  logic group_done;
  logic serial_valid;
  logic [1:0] serial_word_valid;
  logic [1:0][PSUM_WORD_W-1:0] serial_data;
  logic serial_ready;
  logic net_add_valid;
  logic [1:0] net_add_word_valid;
  logic [1:0][PSUM_WORD_W-1:0] net_add_data;
  logic net_add_ready;
  logic net_add_take;
  logic net_serial_take;
  logic net_float;
  logic net_float_take;
  logic net_float_ready;
  logic net_float_valid;
  logic [PSUM_WORD_W-1:0] net_float_data;
  logic net_float_busy;
  logic net_float_pop;
  logic net_stage_take;
  logic glb_add_ready;
  logic glb_add_take;
  logic int_out_valid;
  logic [1:0] int_out_word_valid;
  logic [1:0][PSUM_WORD_W-1:0] int_out_data;
  logic glb_stage_take;
  logic glb_float;
  logic glb_float_take;
  logic glb_float_ready;
  logic glb_float_valid;
  logic [PSUM_WORD_W-1:0] glb_float_data;
  logic glb_float_busy;
  logic [PSUM_WORD_W-1:0] net_head;
  logic net_head_valid;
  logic net_full;
  logic [NET_COUNT_W-1:0] net_count;
  logic net_pop;

  // MODE COPIES
  // The mode bit selects the word of every multiplexer of the adder tree and
  // of the output, several thousand loads. It changes only at a compute
  // commit, while the drain is idle (the cluster checker asserts this), so
  // the drain works from registered copies one cycle behind the bit: one for
  // each word of the tree (index (PES >> k) + j for word j of level k, index
  // 0 for the identity words of disabled PEs), one for each output word, and
  // one for the handshake logic, so that no valid or ready waits behind the
  // buffer tree of the word multiplexers. Every copy has a process of its own
  // with keep, which stops synthesis from merging the copies.
  for (genvar i = 0; i < MODE_COPIES; i++) begin : g_mode_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) float_copy[i] <= 1'b0;
      else float_copy[i] <= float_mode;
    end
  end

  assign float_sel  = float_copy[PES-1:0];
  assign float_out  = float_copy[PES+1:PES];
  assign float_ctrl = float_copy[PES+2];

  // PE DRAIN QUEUE
  // Every PE word is pushed at the same drain step and popped together, so
  // the words of all PEs share one queue. One set of pointers keeps the
  // load of the pop to a few flops.
  cn_fifo #(
      .WIDTH(PES * PSUM_WORD_W),
      .DEPTH(DRAIN_DEPTH),
      .BANKS(PES)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (push),
      .push_data(push_data),
      .full     (queue_full),
      .pop      (step_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  for (genvar p = 0; p < PES; p++) begin : g_queue_word
    assign level_word[0][p] = pe_enable[p] ? queue_head[p] : (float_sel[0] ? FLOAT_IDENTITY : '0);
  end

  assign level_valid[0] = !queue_empty;
  assign step_pop = level_valid[0] && level_ready[0];
  assign group = (group_log2 > 3'(GROUP_LEVELS)) ? GROUP_W'(GROUP_LEVELS) : GROUP_W'(group_log2);

  // GROUP ADDER TREE
  // Levels above the group size are bypassed, so the tree adds one stage per
  // level of the group, or three in binary32, and the depth is fixed for a
  // layer.
  assign level_float_word[0] = level_word[0];
  assign level_in_ready[0] = 1'b0;
  assign level_busy[0] = 1'b0;

  for (genvar k = 1; k <= GROUP_LEVELS; k++) begin : g_level
    localparam int unsigned WORDS = PES >> k;
    logic [WORDS-1:0][PSUM_WORD_W-1:0] sum_q;
    logic [WORDS-1:0][PSUM_WORD_W-1:0] even_word;
    logic [WORDS-1:0][PSUM_WORD_W-1:0] odd_word;
    logic [WORDS-1:0][PSUM_WORD_W-1:0] float_even_word;
    logic [WORDS-1:0][PSUM_WORD_W-1:0] float_odd_word;
    logic [WORDS-1:0][PSUM_WORD_W-1:0] float_word;
    logic [WORDS-1:0][PSUM_WORD_W-1:0] word;
    logic valid_q;
    logic take;
    logic float_take;
    logic float_ready;
    logic float_valid;
    logic float_busy;

    for (genvar j = 0; j < WORDS; j++) begin : g_pair
      assign even_word[j] = level_word[k-1][2*j];
      assign odd_word[j] = level_word[k-1][2*j+1];
      assign float_even_word[j] = level_float_word[k-1][2*j];
      assign float_odd_word[j] = level_float_word[k-1][2*j+1];
    end

    // INTEGER
    assign take = !float_ctrl && (GROUP_W'(k) <= group) && level_valid[k-1] && level_ready[k-1];

    always_ff @(posedge clk) begin
      if (!rst_n || flush) begin
        valid_q <= 1'b0;
      end else if (take) begin
        valid_q <= 1'b1;
      end else if (level_ready[k]) begin
        valid_q <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (take) begin
        for (int j = 0; j < WORDS; j++) sum_q[j] <= add_lanes(even_word[j], odd_word[j]);
      end
    end

    // BINARY32
    assign float_take = float_ctrl && (GROUP_W'(k) <= group) && level_valid[k-1] && level_ready[k-1];

    // Three words cover the rate of FP8 drain steps, at most one every
    // second cycle, and save a fourth word of every level. The operands are
    // the binary32 words of the level below, taken without a mode
    // multiplexer, because the fan-out of the mode bit ahead of the align
    // stage misses timing.
    cn_cluster_float_add #(
        .WORDS(WORDS),
        .DEPTH(3)
    ) u_float (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (float_take),
        .in_ready (float_ready),
        .in_a     (float_even_word),
        .in_b     (float_odd_word),
        .out_valid(float_valid),
        .out_data (float_word),
        .out_ready(float_ctrl && level_ready[k]),
        .busy     (float_busy)
    );

    for (genvar j = 0; j < WORDS; j++) begin : g_word
      assign word[j] = float_sel[(PES>>k)+j] ? float_word[j] : sum_q[j];
    end

    assign level_in_ready[k] = float_ctrl ? float_ready : !valid_q || level_ready[k];
    assign level_float_word[k] = (PES * PSUM_WORD_W)'(float_word);
    assign level_word[k] = (PES * PSUM_WORD_W)'(word);
    assign level_valid[k] = float_ctrl ? float_valid : valid_q;
    assign level_busy[k] = valid_q || float_busy;
  end

  always_comb begin
    level_ready = '0;
    for (int k = GROUP_LEVELS; k >= 0; k--) begin
      if (GROUP_W'(k) == group) level_ready[k] = group_valid && group_done;
      else if (GROUP_W'(k) < group) level_ready[k] = level_in_ready[k+1];
    end
  end

  assign group_word  = level_word[group];
  assign group_valid = level_valid[group];

  // GROUP SELECT
  always_comb begin
    group_mask = '0;
    for (int p = 0; p < PES; p++) begin
      if (pe_enable[p]) group_mask[PE_W'(p)>>group] = 1'b1;
    end
  end

  assign pair_mode = !net_in && !glb_in;
  assign remaining = group_mask & ~emitted;

  always_comb begin
    first_index  = '0;
    second_index = '0;
    has_first    = 1'b0;
    has_second   = 1'b0;
    for (int j = PES - 1; j >= 0; j--) begin
      if (remaining[j]) begin
        second_index = first_index;
        has_second   = has_first;
        first_index  = PE_W'(j);
        has_first    = 1'b1;
      end
    end
    emit_pair = pair_mode && has_second;
    remaining_after = remaining;
    remaining_after[first_index] = 1'b0;
    if (emit_pair) remaining_after[second_index] = 1'b0;
  end

  // A level word whose groups are all disabled leaves without output.
  assign emit = group_valid && has_first && serial_ready;
  assign group_done = !has_first || (emit && remaining_after == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      emitted <= '0;
    end else if (group_valid && group_done) begin
      emitted <= '0;
    end else if (emit) begin
      emitted <= ~remaining_after & group_mask;
    end
  end

  // SERIAL STAGE
  assign serial_ready = !serial_valid || net_stage_take;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      serial_valid <= 1'b0;
    end else if (emit) begin
      serial_valid <= 1'b1;
    end else if (net_stage_take) begin
      serial_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      serial_word_valid <= {emit_pair, 1'b1};
      serial_data[0] <= group_word[first_index];
      serial_data[1] <= emit_pair ? group_word[second_index] : '0;
    end
  end

  // PSUM NETWORK ADD
  cn_fifo #(
      .WIDTH(PSUM_WORD_W),
      .DEPTH(NOC_BUF_DEPTH)
  ) u_net_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (net_valid),
      .push_data(net_data),
      .full     (net_full),
      .pop      (net_pop),
      .pop_data (net_head),
      .empty    (net_empty),
      .count    (net_count)
  );

  assign net_head_valid = !net_empty;
  assign net_float = float_ctrl && net_in;
  assign net_add_ready = !net_add_valid || glb_stage_take;
  assign net_serial_take = !net_float && serial_valid && net_add_ready && (!net_in || net_head_valid);
  assign net_float_take = net_float && serial_valid && net_head_valid && net_float_ready;
  assign net_float_pop = net_float && net_float_valid && net_add_ready;
  assign net_add_take = net_serial_take || net_float_pop;
  assign net_stage_take = net_serial_take || net_float_take;
  assign net_pop = net_head_valid && (discard || (net_stage_take && net_in));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      net_credit <= 1'b0;
    end else begin
      net_credit <= net_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      net_add_valid <= 1'b0;
    end else if (net_add_take) begin
      net_add_valid <= 1'b1;
    end else if (glb_stage_take) begin
      net_add_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (net_float_pop) begin
      net_add_word_valid <= 2'b01;
      net_add_data[0] <= net_float_data;
      net_add_data[1] <= '0;
    end else if (net_serial_take) begin
      net_add_word_valid <= serial_word_valid;
      net_add_data[0] <= net_in ? add_lanes(serial_data[0], net_head) : serial_data[0];
      net_add_data[1] <= serial_data[1];
    end
  end

  // A psum-in add leaves one word per cycle, so the binary32 path carries
  // word 0 only. Its sums go through the net_add register, which costs a
  // cycle but keeps the mode multiplexer out of the GLB adder's align stage.
  cn_cluster_float_add u_net_float (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (net_float_take),
      .in_ready (net_float_ready),
      .in_a     (serial_data[0]),
      .in_b     (net_head),
      .out_valid(net_float_valid),
      .out_data (net_float_data),
      .out_ready(net_float_pop),
      .busy     (net_float_busy)
  );

  // GLB PSUM ADD
  assign glb_float = float_ctrl && glb_in;
  assign glb_add_ready = !int_out_valid || out_ready;
  assign glb_add_take = !glb_float && net_add_valid && glb_add_ready && (!glb_in || glb_valid);
  assign glb_float_take = glb_float && net_add_valid && glb_valid && glb_float_ready;
  assign glb_stage_take = glb_add_take || glb_float_take;
  assign glb_ready = glb_float ? net_add_valid && glb_float_ready : net_add_valid && glb_add_ready && glb_in;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      int_out_valid <= 1'b0;
    end else if (glb_add_take) begin
      int_out_valid <= 1'b1;
    end else if (out_ready) begin
      int_out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (glb_add_take) begin
      int_out_word_valid <= net_add_word_valid;
      int_out_data[0] <= glb_in ? add_lanes(net_add_data[0], glb_data) : net_add_data[0];
      int_out_data[1] <= net_add_data[1];
    end
  end

  cn_cluster_float_add u_glb_float (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (glb_float_take),
      .in_ready (glb_float_ready),
      .in_a     (net_add_data[0]),
      .in_b     (glb_data),
      .out_valid(glb_float_valid),
      .out_data (glb_float_data),
      .out_ready(glb_float && out_ready),
      .busy     (glb_float_busy)
  );

  // OUTPUT
  assign out_valid = glb_float ? glb_float_valid : int_out_valid;
  assign out_word_valid = glb_float ? 2'b01 : int_out_word_valid;
  assign out_data[0] = float_out[0] && glb_in ? glb_float_data : int_out_data[0];
  assign out_data[1] = float_out[1] && glb_in ? '0 : int_out_data[1];

  assign idle = !(|level_valid || |level_busy || serial_valid || net_add_valid || net_float_busy || int_out_valid ||
      glb_float_busy);

  // Queue and buffer occupancy is observed by the bound checker.
  logic unused_status;
  assign unused_status = ^{queue_full, queue_count, net_full, net_count};

endmodule
