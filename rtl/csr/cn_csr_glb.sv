// Error injection and scrub registers of the global buffer.
module cn_csr_glb
  import cn_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   write_inject_ctrl,
    input  logic                   write_inject_row,
    input  logic                   write_scrub_ctrl,
    input  logic                   write_scrub_interval,
    input  logic [AXIL_DATA_W-1:0] write_data,
    input  logic [AXIL_DATA_W-1:0] write_mask,
    input  logic                   inject_fired,
    input  logic                   scrub_pass,
    input  logic [            4:0] scrub_corrected_in,
    input  logic [            4:0] scrub_uncorrectable_in,
    input  logic [ GLB_GROW_W-1:0] scrub_error_row,
    output logic                   inject_arm,
    output logic [ GLB_GROW_W-1:0] inject_row,
    output logic [            1:0] inject_lane,
    output logic [ ECC_CODE_W-1:0] inject_mask,
    output logic [AXIL_DATA_W-1:0] inject_ctrl,             // ECC_INJECT_CTRL as read
    output logic                   scrub_enable,
    output logic [           23:0] scrub_interval,
    output logic [           31:0] scrub_passes,
    output logic [           31:0] scrub_corrected,
    output logic [           31:0] scrub_uncorrectable,
    output logic [ GLB_GROW_W-1:0] scrub_last_row
);

  localparam int unsigned CODE_BIT_W = 6;
  localparam logic [23:0] SCRUB_INTERVAL_RESET = 24'h00_0100;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // ==========================================================================
  // ERROR INJECTION
  // ==========================================================================
  logic                   inject_double;
  logic [ CODE_BIT_W-1:0] inject_bit_a;
  logic [ CODE_BIT_W-1:0] inject_bit_b;
  // Merged words are 32 bits wide and only the field bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_DATA_W-1:0] inject_ctrl_word;
  logic [AXIL_DATA_W-1:0] inject_row_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign inject_ctrl = {10'b0, inject_bit_b, 2'b0, inject_bit_a, 4'b0, inject_lane, inject_double, inject_arm};
  assign inject_ctrl_word = merge(inject_ctrl, write_data, write_mask);
  assign inject_row_word = merge(32'(inject_row), write_data, write_mask);

  // A write in the cycle the injection fires wins, so a new arming is kept.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_arm    <= 1'b0;
      inject_double <= 1'b0;
      inject_lane   <= '0;
      inject_bit_a  <= '0;
      inject_bit_b  <= '0;
      inject_row    <= '0;
    end else begin
      if (write_inject_ctrl) begin
        inject_arm    <= inject_ctrl_word[0];
        inject_double <= inject_ctrl_word[1];
        inject_lane   <= inject_ctrl_word[3:2];
        inject_bit_a  <= inject_ctrl_word[13:8];
        inject_bit_b  <= inject_ctrl_word[21:16];
      end else if (inject_fired) begin
        inject_arm <= 1'b0;
      end
      if (write_inject_row) inject_row <= inject_row_word[GLB_GROW_W-1:0];
    end
  end

  // bit numbers past the code word select nothing
  always_comb begin
    inject_mask = '0;
    for (int k = 0; k < ECC_CODE_W; k++) begin
      inject_mask[k] = inject_bit_a == CODE_BIT_W'(k) || (inject_double && inject_bit_b == CODE_BIT_W'(k));
    end
  end

  // ==========================================================================
  // SCRUB
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AXIL_DATA_W-1:0] scrub_interval_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [           32:0] scrub_corrected_sum;
  logic [           32:0] scrub_uncorrectable_sum;

  assign scrub_interval_word     = merge({8'b0, scrub_interval}, write_data, write_mask);
  assign scrub_corrected_sum     = {1'b0, scrub_corrected} + 33'(scrub_corrected_in);
  assign scrub_uncorrectable_sum = {1'b0, scrub_uncorrectable} + 33'(scrub_uncorrectable_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_enable        <= 1'b0;
      scrub_interval      <= SCRUB_INTERVAL_RESET;
      scrub_passes        <= '0;
      scrub_corrected     <= '0;
      scrub_uncorrectable <= '0;
      scrub_last_row      <= '0;
    end else begin
      if (write_scrub_ctrl) scrub_enable <= write_data[0];
      if (write_scrub_interval) scrub_interval <= scrub_interval_word[23:0];
      if (scrub_pass) scrub_passes <= scrub_passes + 1'b1;
      scrub_corrected <= scrub_corrected_sum[32] ? '1 : scrub_corrected_sum[31:0];
      scrub_uncorrectable <= scrub_uncorrectable_sum[32] ? '1 : scrub_uncorrectable_sum[31:0];
      if (scrub_uncorrectable_in != '0) scrub_last_row <= scrub_error_row;
    end
  end

endmodule
