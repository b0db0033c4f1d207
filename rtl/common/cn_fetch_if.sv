// Command-fetch reads from the command processor through the DMA (ARID 62 and 63).
interface cn_fetch_if;
  import cn_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  logic [AXI_ADDR_W-1:0] req_addr;  // 32-byte aligned, burst within 4 KiB
  logic [           3:0] req_beats;  // 1 to 8
  logic                  req_id;  // 0 is ARID 62, 1 is ARID 63
  logic                  rsp_valid;  // no back-pressure, the DMA buffers
  logic [AXI_DATA_W-1:0] rsp_data;
  logic                  rsp_last;
  logic                  rsp_id;
  logic                  rsp_error;

  modport cmd(output req_valid, req_addr, req_beats, req_id, input req_ready, rsp_valid, rsp_data, rsp_last, rsp_id, rsp_error);
  modport dma(input req_valid, req_addr, req_beats, req_id, output req_ready, rsp_valid, rsp_data, rsp_last, rsp_id, rsp_error);
endinterface
