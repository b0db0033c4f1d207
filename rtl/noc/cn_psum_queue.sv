// Drain word queue: takes one or two psum words per cycle and releases one.
module cn_psum_queue
  import cn_pkg::*;
#(
    parameter int unsigned BANK_DEPTH = 2  // words per bank, two banks alternate
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    flush,
    input  logic                                    in_valid,
    // Word 0 is always valid with in_valid.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            1:0]                  in_word_valid,  // 01 or 11
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [            1:0][PSUM_WORD_W-1:0] in_data,
    output logic                                    in_ready,
    output logic                                    out_valid,
    output logic [PSUM_WORD_W-1:0]                  out_data,
    input  logic                                    out_pop,
    output logic                                    empty
);

  localparam int unsigned COUNT_W = $clog2(BANK_DEPTH + 1);

  logic write_bank;  // bank of the next first word
  logic read_bank;
  logic accept;
  logic [1:0] push;
  logic [1:0] pop;
  logic [1:0] bank_full;
  logic [1:0] bank_empty;
  logic [1:0][PSUM_WORD_W-1:0] push_data;
  logic [1:0][PSUM_WORD_W-1:0] head;
  // Bank counts are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0][COUNT_W-1:0] bank_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Word k of the stream goes to bank (k + first bank) mod 2, so that two
  // words can enter in one cycle and leave in order one at a time.
  assign in_ready = !bank_full[0] && !bank_full[1];
  assign accept   = in_valid && in_ready;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      push[b] = accept && ((b[0] == write_bank) || in_word_valid[1]);
      push_data[b] = (b[0] == write_bank) ? in_data[0] : in_data[1];
      pop[b] = out_pop && (b[0] == read_bank);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    cn_fifo #(
        .WIDTH(PSUM_WORD_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .push     (push[b]),
        .push_data(push_data[b]),
        .full     (bank_full[b]),
        .pop      (pop[b]),
        .pop_data (head[b]),
        .empty    (bank_empty[b]),
        .count    (bank_count[b])
    );
  end

  assign out_valid = !bank_empty[read_bank];
  assign out_data  = head[read_bank];
  assign empty     = bank_empty[0] && bank_empty[1];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_bank <= 1'b0;
      read_bank  <= 1'b0;
    end else begin
      if (accept && !in_word_valid[1]) write_bank <= !write_bank;
      if (out_pop) read_bank <= !read_bank;
    end
  end

endmodule
