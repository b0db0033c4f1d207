// Testbench clock and reset.
interface cn_tb_clock_if;
  logic clk;
  logic rst_n;
endinterface
