// Testbench view of the AXI4 memory link.
interface cn_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  logic         ar_valid;
  logic         ar_ready;
  logic [  5:0] ar_id;
  logic [ 39:0] ar_addr;
  logic [  7:0] ar_len;
  logic [  2:0] ar_size;
  logic [  1:0] ar_burst;

  logic         r_valid;
  logic         r_ready;
  logic [  5:0] r_id;
  logic [255:0] r_data;
  logic [  1:0] r_resp;
  logic         r_last;

  logic         aw_valid;
  logic         aw_ready;
  logic [  5:0] aw_id;
  logic [ 39:0] aw_addr;
  logic [  7:0] aw_len;
  logic [  2:0] aw_size;
  logic [  1:0] aw_burst;

  logic         w_valid;
  logic         w_ready;
  logic [255:0] w_data;
  logic [ 31:0] w_strb;
  logic         w_last;

  logic         b_valid;
  logic         b_ready;
  logic [  5:0] b_id;
  logic [  1:0] b_resp;
endinterface
