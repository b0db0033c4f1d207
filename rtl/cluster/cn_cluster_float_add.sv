// Lane-wise binary32 add of psum words, followed by a queue for the words in flight.
module cn_cluster_float_add
  import cn_pkg::*;
#(
    parameter  int unsigned WORDS = 1,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned WIDTH = WORDS * PSUM_WORD_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,  // drop every word held

    // OPERANDS
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_a,
    input  logic [WIDTH-1:0] in_b,

    // SUM
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data,
    input  logic             out_ready,
    output logic             busy
);

  localparam int unsigned LANE_W = PSUM_WORD_W / LANES;
  localparam int unsigned ADDERS = WIDTH / LANE_W;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned HELD_W = COUNT_W + 1;

  logic [ADDERS-1:0][ LANE_W-1:0] sum;
  logic                           take;
  logic                           align_valid;  // word in the align stage
  logic                           add_valid;  // word in the add stage
  logic [ WORDS-1:0]              queue_full;
  logic [ WORDS-1:0]              queue_empty;
  logic [ WORDS-1:0][COUNT_W-1:0] queue_count;
  logic [HELD_W-1:0]              held;

  // The adders never stall, so a word enters only when the queue has room
  // for it and for every word still in the adders.
  assign held = HELD_W'(align_valid) + HELD_W'(add_valid) + HELD_W'(queue_count[0]);
  assign in_ready = held < HELD_W'(DEPTH);
  assign take = in_valid && in_ready;

  // ADDERS
  for (genvar u = 0; u < ADDERS; u++) begin : g_lane
    /* verilator lint_off PINCONNECTEMPTY */
    cn_fp32_add u_add (
        .clk            (clk),
        .a              (in_a[u*LANE_W+:LANE_W]),
        .b              (in_b[u*LANE_W+:LANE_W]),
        .sum            (sum[u]),
        .sum_exponent   (),
        .sum_significand()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      align_valid <= 1'b0;
      add_valid   <= 1'b0;
    end else begin
      align_valid <= take;
      add_valid   <= align_valid;
    end
  end

  // QUEUES
  // One queue per word keeps every memory the size of a drain queue. The
  // queues are pushed and popped together, so queue 0 speaks for all.
  for (genvar w = 0; w < WORDS; w++) begin : g_queue
    cn_fifo #(
        .WIDTH(PSUM_WORD_W),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .push     (add_valid),
        .push_data(PSUM_WORD_W'(sum[w*LANES+:LANES])),
        .full     (queue_full[w]),
        .pop      (out_valid && out_ready),
        .pop_data (out_data[w*PSUM_WORD_W+:PSUM_WORD_W]),
        .empty    (queue_empty[w]),
        .count    (queue_count[w])
    );
  end

  assign out_valid = !queue_empty[0];
  assign busy = align_valid || add_valid || !queue_empty[0];

  // Queue room is asserted by the bound checker.
  logic unused_status;
  assign unused_status = ^{queue_full, queue_empty, queue_count};

endmodule
