// Fabric side of one node's global-buffer slice: a registered DMA link per bank, plus status, injection and scrub.
interface cn_glb_slice_if;
  import cn_pkg::*;

  // The slice queues up to LINK_DEPTH DMA requests per bank, and the fabric
  // holds one credit per entry. A request is registered in the slice queue,
  // granted from its head and credited back from a register, and the fabric
  // spends a credit the cycle after it arrives, so three keep one request a
  // cycle going.
  localparam int unsigned LINK_DEPTH = 3;

  logic [            1:0]                   valid;  // per bank, one request, driven by the fabric without a register
  logic [            1:0]                   we;
  logic [            1:0][   GLB_ROW_W-1:0] addr;
  logic [            1:0][GLB_ROW_BITS-1:0] wdata;
  logic [            1:0][   GLB_LANES-1:0] lane_we;
  logic [            1:0]                   credit;  // registered, one per granted request
  logic [            1:0]                   credit_write;  // the granted request was a write
  logic [            1:0]                   rvalid;  // registered, reads of a bank in grant order
  logic [            1:0][GLB_ROW_BITS-1:0] rdata;
  logic [            1:0]                   rerr;

  logic                                     init_done;
  logic [            1:0]                   ecc_corrected;  // pulse per bank
  logic [            1:0]                   ecc_uncorrectable;  // pulse per bank
  logic [  GLB_ROW_W-1:0]                   ecc_row;  // row of the last uncorrectable error

  logic                                     inject_arm;  // this node holds the injection row
  logic [GLB_LOCAL_W-1:0]                   inject_row;
  logic [            1:0]                   inject_lane;
  logic [ ECC_CODE_W-1:0]                   inject_mask;
  logic                                     inject_fired;  // pulse

  logic                                     scrub_start;  // pulse, visit scrub_row
  logic [  GLB_ROW_W-1:0]                   scrub_row;
  logic                                     scrub_done;  // pulse, both banks finished the visit
  logic [            1:0]                   scrub_corrected;  // pulse per bank, row written back
  logic [            1:0]                   scrub_uncorrectable;  // pulse per bank

  modport fabric(
      output valid, we, addr, wdata, lane_we, inject_arm, inject_row, inject_lane, inject_mask, scrub_start, scrub_row,
      input credit, credit_write, rvalid, rdata, rerr, init_done, ecc_corrected, ecc_uncorrectable, ecc_row,
      inject_fired, scrub_done, scrub_corrected, scrub_uncorrectable
  );
  modport slice(
      input valid, we, addr, wdata, lane_we, inject_arm, inject_row, inject_lane, inject_mask, scrub_start, scrub_row,
      output credit, credit_write, rvalid, rdata, rerr, init_done, ecc_corrected, ecc_uncorrectable, ecc_row,
      inject_fired, scrub_done, scrub_corrected, scrub_uncorrectable
  );
endinterface
