// AXI4 master link of the DMA.
interface cn_axi_if;
  import cn_pkg::*;

  logic                    ar_valid;
  logic                    ar_ready;
  logic [  AXI_ID_W-1:0]   ar_id;
  logic [AXI_ADDR_W-1:0]   ar_addr;
  logic [           7:0]   ar_len;
  logic [           2:0]   ar_size;
  logic [           1:0]   ar_burst;

  logic                    r_valid;
  logic                    r_ready;
  logic [  AXI_ID_W-1:0]   r_id;
  logic [AXI_DATA_W-1:0]   r_data;
  logic [           1:0]   r_resp;
  logic                    r_last;

  logic                    aw_valid;
  logic                    aw_ready;
  logic [  AXI_ID_W-1:0]   aw_id;
  logic [AXI_ADDR_W-1:0]   aw_addr;
  logic [           7:0]   aw_len;
  logic [           2:0]   aw_size;
  logic [           1:0]   aw_burst;

  logic                    w_valid;
  logic                    w_ready;
  logic [AXI_DATA_W-1:0]   w_data;
  logic [AXI_STRB_W-1:0]   w_strb;
  logic                    w_last;

  logic                    b_valid;
  logic                    b_ready;
  logic [  AXI_ID_W-1:0]   b_id;
  logic [           1:0]   b_resp;

  modport master(
      output ar_valid, ar_id, ar_addr, ar_len, ar_size, ar_burst,
      input ar_ready,
      input r_valid, r_id, r_data, r_resp, r_last,
      output r_ready,
      output aw_valid, aw_id, aw_addr, aw_len, aw_size, aw_burst,
      input aw_ready,
      output w_valid, w_data, w_strb, w_last,
      input w_ready,
      input b_valid, b_id, b_resp,
      output b_ready
  );

  modport slave(
      input ar_valid, ar_id, ar_addr, ar_len, ar_size, ar_burst,
      output ar_ready,
      output r_valid, r_id, r_data, r_resp, r_last,
      input r_ready,
      input aw_valid, aw_id, aw_addr, aw_len, aw_size, aw_burst,
      output aw_ready,
      input w_valid, w_data, w_strb, w_last,
      output w_ready,
      output b_valid, b_id, b_resp,
      input b_ready
  );

  modport monitor(
      input ar_valid, ar_ready, ar_id, ar_addr, ar_len, ar_size, ar_burst,
      input r_valid, r_ready, r_id, r_data, r_resp, r_last,
      input aw_valid, aw_ready, aw_id, aw_addr, aw_len, aw_size, aw_burst,
      input w_valid, w_ready, w_data, w_strb, w_last,
      input b_valid, b_ready, b_id, b_resp
  );
endinterface
