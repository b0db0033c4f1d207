// Fabric side of one node's global-buffer slice: a DMA port per bank, plus status.
interface cn_glb_slice_if;
  import cn_pkg::*;

  logic [1:0]                   req;  // per bank, held until gnt
  logic [1:0]                   gnt;
  logic [1:0]                   we;
  logic [1:0][   GLB_ROW_W-1:0] addr;
  logic [1:0][GLB_ROW_BITS-1:0] wdata;
  logic [1:0][   GLB_LANES-1:0] lane_we;
  logic [1:0]                   rvalid;  // GLB_RD_LATENCY cycles after a read grant
  logic [1:0][GLB_ROW_BITS-1:0] rdata;
  logic [1:0]                   rerr;

  logic                         init_done;
  logic [1:0]                   ecc_corrected;  // pulse per bank
  logic [1:0]                   ecc_uncorrectable;  // pulse per bank
  logic [   GLB_ROW_W-1:0]      ecc_row;  // row of the last uncorrectable error

  modport fabric(output req, we, addr, wdata, lane_we,
                 input gnt, rvalid, rdata, rerr, init_done, ecc_corrected, ecc_uncorrectable, ecc_row);
  modport slice(input req, we, addr, wdata, lane_we,
                output gnt, rvalid, rdata, rerr, init_done, ecc_corrected, ecc_uncorrectable, ecc_row);
endinterface
