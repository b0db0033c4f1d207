// Cycle, ECC and performance counters of the register file.
module cn_csr_counters
  import cn_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [           4:0] ecc_corrected_in,
    input  logic                  ecc_uncorrectable_in,
    input  logic [GLB_GROW_W-1:0] ecc_addr,
    input  logic                  layer_done,
    input  logic                  tile_done,
    input  logic                  tile_overrun,
    input  logic [ MAX_NODES-1:0] cluster_busy,
    input  logic                  snapshot,              // CYCLE_LO read
    output logic [          31:0] ecc_corrected,
    output logic [          31:0] ecc_uncorrectable,
    output logic [GLB_GROW_W-1:0] ecc_last_row,
    output logic [          31:0] cycle_low,
    output logic [          31:0] cycle_snapshot,
    output logic [          31:0] layers_done,
    output logic [          31:0] tiles_done,
    output logic [          31:0] tile_overruns,
    output logic [          31:0] busy_cycles
);

  localparam logic [31:0] COUNT_MAX = '1;

  // ECC COUNTERS
  logic [32:0] corrected_sum;

  assign corrected_sum = {1'b0, ecc_corrected} + 33'(ecc_corrected_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_corrected     <= '0;
      ecc_uncorrectable <= '0;
      ecc_last_row      <= '0;
    end else begin
      ecc_corrected <= corrected_sum[32] ? COUNT_MAX : corrected_sum[31:0];
      if (ecc_uncorrectable_in) begin
        ecc_last_row <= ecc_addr;
        if (ecc_uncorrectable != COUNT_MAX) ecc_uncorrectable <= ecc_uncorrectable + 1'b1;
      end
    end
  end

  // CYCLE COUNTER
  // The carry into the upper half is registered one cycle ahead of the wrap
  // to keep the 64-bit increment out of a single cycle.
  logic [31:0] cycle_high;
  logic        low_wraps;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_low      <= '0;
      cycle_high     <= '0;
      low_wraps      <= 1'b0;
      cycle_snapshot <= '0;
    end else begin
      cycle_low <= cycle_low + 1'b1;
      low_wraps <= cycle_low == 32'hFFFF_FFFE;
      if (low_wraps) cycle_high <= cycle_high + 1'b1;
      if (snapshot) cycle_snapshot <= cycle_high;
    end
  end

  // EVENT COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layers_done   <= '0;
      tiles_done    <= '0;
      tile_overruns <= '0;
      busy_cycles   <= '0;
    end else begin
      if (layer_done) layers_done <= layers_done + 1'b1;
      if (tile_done) tiles_done <= tiles_done + 1'b1;
      if (tile_overrun) tile_overruns <= tile_overruns + 1'b1;
      if (|cluster_busy) busy_cycles <= busy_cycles + 1'b1;
    end
  end

endmodule
