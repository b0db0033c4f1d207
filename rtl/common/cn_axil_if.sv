// AXI4-Lite register link.
interface cn_axil_if;
  import cn_pkg::*;

  logic                   aw_valid;
  logic                   aw_ready;
  logic [AXIL_ADDR_W-1:0] aw_addr;
  logic                   w_valid;
  logic                   w_ready;
  logic [AXIL_DATA_W-1:0] w_data;
  logic [            3:0] w_strb;
  logic                   b_valid;
  logic                   b_ready;
  logic [            1:0] b_resp;
  logic                   ar_valid;
  logic                   ar_ready;
  logic [AXIL_ADDR_W-1:0] ar_addr;
  logic                   r_valid;
  logic                   r_ready;
  logic [AXIL_DATA_W-1:0] r_data;
  logic [            1:0] r_resp;

  modport slave(
      input aw_valid, aw_addr, w_valid, w_data, w_strb, b_ready, ar_valid, ar_addr, r_ready,
      output aw_ready, w_ready, b_valid, b_resp, ar_ready, r_valid, r_data, r_resp
  );

  modport master(
      output aw_valid, aw_addr, w_valid, w_data, w_strb, b_ready, ar_valid, ar_addr, r_ready,
      input aw_ready, w_ready, b_valid, b_resp, ar_ready, r_valid, r_data, r_resp
  );
endinterface
