// Testbench view of both semaphore links.
interface cn_tb_sem_if (
    input logic clk,
    input logic rst_n
);
  logic       tx_valid;
  logic       tx_ready;
  logic [1:0] tx_dest;
  logic [3:0] tx_index;
  logic       rx_valid;
  logic       rx_ready;
  logic [1:0] rx_src;
  logic [3:0] rx_index;
endinterface
