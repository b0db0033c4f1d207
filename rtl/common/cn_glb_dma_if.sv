// DMA side of the global-buffer access fabric: two row writes and two row reads per cycle.
interface cn_glb_dma_if;
  import cn_pkg::*;

  logic [1:0]                   wr_valid;
  logic [1:0]                   wr_ready;
  logic [1:0][  GLB_GROW_W-1:0] wr_addr;
  logic [1:0][GLB_ROW_BITS-1:0] wr_data;
  logic [1:0][   GLB_LANES-1:0] wr_lane_we;
  logic                         wr_idle;  // every accepted write has reached its bank

  logic                         rd_valid;
  logic                         rd_ready;
  logic [1:0]                   rd_row_valid;
  logic [1:0][  GLB_GROW_W-1:0] rd_addr;
  logic                         rsp_valid;  // in request order, no back-pressure
  logic [1:0][GLB_ROW_BITS-1:0] rsp_data;
  logic [1:0]                   rsp_err;

  modport dma(output wr_valid, wr_addr, wr_data, wr_lane_we, rd_valid, rd_row_valid, rd_addr,
              input wr_ready, wr_idle, rd_ready, rsp_valid, rsp_data, rsp_err);
  modport glb(input wr_valid, wr_addr, wr_data, wr_lane_we, rd_valid, rd_row_valid, rd_addr,
              output wr_ready, wr_idle, rd_ready, rsp_valid, rsp_data, rsp_err);
endinterface
