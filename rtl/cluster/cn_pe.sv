// One processing element: iact, weight and psum register files around one MAC.
module cn_pe
  import cn_pkg::*;
#(
    parameter  int unsigned IACT_DEPTH    = IACT_RF_DEPTH,
    parameter  int unsigned WGT_DEPTH     = WGT_RF_DEPTH,
    parameter  int unsigned PSUM_DEPTH    = PSUM_RF_DEPTH,
    parameter  int unsigned RELEASE_W     = 9,
    localparam int unsigned IACT_OFFSET_W = $clog2(IACT_DEPTH) + 1,
    localparam int unsigned WGT_OFFSET_W  = $clog2(WGT_DEPTH) + 1,
    localparam int unsigned PSUM_ADDR_W   = $clog2(PSUM_DEPTH),
    localparam int unsigned BYTE_SEL_W    = $clog2(NOC_ENTRY_W / 8)
) (
    input logic         clk,
    input logic         rst_n,
    input logic         clear,
    input cn_mac_mode_e mac_mode,
    input logic         elementwise,

    // FILL
    input  logic [1:0]                  iact_write,
    input  logic [1:0][NOC_ENTRY_W-1:0] iact_entry,
    output logic [1:0]                  iact_room,
    input  logic [1:0]                  wgt_write,
    input  logic [1:0][NOC_ENTRY_W-1:0] wgt_entry,
    output logic [1:0]                  wgt_room,

    // ISSUE
    input  logic [IACT_OFFSET_W-1:0] iact_offset,
    input  logic [ WGT_OFFSET_W-1:0] wgt_offset,
    input  logic [    RELEASE_W-1:0] iact_release,
    input  logic [    RELEASE_W-1:0] wgt_release,
    output logic                     iact_held,
    output logic                     wgt_held,

    // PIPELINE
    input  logic                   read_valid,
    input  logic                   mul_valid,
    input  logic [ BYTE_SEL_W-1:0] mul_byte,
    input  logic [PSUM_ADDR_W-1:0] mul_entry,
    input  logic                   acc_valid,
    input  logic                   acc_init,
    input  logic                   write_valid,
    input  logic [PSUM_ADDR_W-1:0] write_entry,
    input  logic                   write_high,   // second drain word of an INT4 entry
    output logic [PSUM_WORD_W-1:0] psum          // accumulate result in the write-back stage
);

  logic                                    wide;  // INT4 weights, broadcast
  logic [NOC_ENTRY_W-1:0]                  iact_word;
  logic [NOC_ENTRY_W-1:0]                  wgt_word;
  logic [PSUM_WORD_W-1:0]                  psum_rf                          [PSUM_DEPTH];
  logic [            1:0][PSUM_WORD_W-1:0] psum_old_q;
  logic [            1:0][PSUM_WORD_W-1:0] psum_new;
  logic [            1:0][PSUM_ADDR_W-1:0] read_word;
  logic [            1:0][PSUM_ADDR_W-1:0] write_word;

  assign wide = mac_mode == MAC_INT4W && !elementwise;

  // INPUT REGISTER FILES
  cn_pe_rf #(
      .DEPTH    (IACT_DEPTH),
      .RELEASE_W(RELEASE_W)
  ) u_iact_rf (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .write        (iact_write),
      .entry        (iact_entry),
      .room         (iact_room),
      .offset       (iact_offset),
      .release_count(iact_release),
      .held         (iact_held),
      .read_valid   (read_valid),
      .word         (iact_word)
  );

  cn_pe_rf #(
      .DEPTH    (WGT_DEPTH),
      .RELEASE_W(RELEASE_W)
  ) u_wgt_rf (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .write        (wgt_write),
      .entry        (wgt_entry),
      .room         (wgt_room),
      .offset       (wgt_offset),
      .release_count(wgt_release),
      .held         (wgt_held),
      .read_valid   (read_valid),
      .word         (wgt_word)
  );

  // PSUM READ
  // With INT4 weights entry e is the file word pair 2e and 2e + 1.
  assign read_word[0] = wide ? {mul_entry[PSUM_ADDR_W-2:0], 1'b0} : mul_entry;
  assign read_word[1] = {mul_entry[PSUM_ADDR_W-2:0], 1'b1};

  always_ff @(posedge clk) begin
    if (mul_valid) begin
      psum_old_q[0] <= psum_rf[read_word[0]];
      psum_old_q[1] <= psum_rf[read_word[1]];
    end
  end

  // MULTIPLY AND ACCUMULATE
  cn_mac u_mac (
      .clk        (clk),
      .rst_n      (rst_n),
      .mode       (mac_mode),
      .elementwise(elementwise),
      .mul_valid  (mul_valid),
      .iact       (iact_word),
      .iact_byte  (mul_byte),
      .weight     (wgt_word),
      .acc_valid  (acc_valid),
      .acc_init   (acc_init),
      .psum_old   (psum_old_q),
      .psum_new   (psum_new)
  );

  // WRITE BACK
  assign write_word[0] = wide ? {write_entry[PSUM_ADDR_W-2:0], 1'b0} : write_entry;
  assign write_word[1] = {write_entry[PSUM_ADDR_W-2:0], 1'b1};

  always_ff @(posedge clk) begin
    if (write_valid) begin
      psum_rf[write_word[0]] <= psum_new[0];
      if (wide) psum_rf[write_word[1]] <= psum_new[1];
    end
  end

  assign psum = write_high ? psum_new[1] : psum_new[0];

endmodule
