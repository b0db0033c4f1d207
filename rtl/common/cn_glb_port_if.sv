// One compute-side requester of a node's global-buffer slice.
interface cn_glb_port_if;
  import cn_pkg::*;

  logic                     req;  // held until gnt
  logic                     gnt;
  logic                     we;
  logic [  GLB_LOCAL_W-1:0] addr;  // bank and row
  logic [ GLB_ROW_BITS-1:0] wdata;
  logic [    GLB_LANES-1:0] lane_we;
  logic                     rvalid;  // GLB_RD_LATENCY cycles after a read grant
  logic [ GLB_ROW_BITS-1:0] rdata;
  logic                     rerr;  // uncorrectable in any lane

  modport requester(output req, we, addr, wdata, lane_we, input gnt, rvalid, rdata, rerr);
  modport glb(input req, we, addr, wdata, lane_we, output gnt, rvalid, rdata, rerr);
endinterface
