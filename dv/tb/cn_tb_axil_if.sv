// Testbench view of the AXI4-Lite register link.
interface cn_tb_axil_if (
    input logic clk,
    input logic rst_n
);
  logic        aw_valid;
  logic        aw_ready;
  logic [11:0] aw_addr;
  logic        w_valid;
  logic        w_ready;
  logic [31:0] w_data;
  logic [ 3:0] w_strb;
  logic        b_valid;
  logic        b_ready;
  logic [ 1:0] b_resp;
  logic        ar_valid;
  logic        ar_ready;
  logic [11:0] ar_addr;
  logic        r_valid;
  logic        r_ready;
  logic [31:0] r_data;
  logic [ 1:0] r_resp;
  logic        irq;
endinterface
