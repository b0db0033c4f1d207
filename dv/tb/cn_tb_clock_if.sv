// Testbench clock and reset.
interface cn_tb_clock_if;
  logic clk;
  logic rst_n;
  logic psum_credit_known;  // the build carries the psum checker flags below
  logic [7:0] psum_credit_out;  // per node, a psum source ran out of credits
endinterface
