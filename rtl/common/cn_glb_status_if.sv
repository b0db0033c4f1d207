// Global-buffer health reported to the control and status unit.
interface cn_glb_status_if;
  import cn_pkg::*;

  logic                  init_done;
  logic [           4:0] ecc_corrected;  // corrected reads this cycle, all banks
  logic                  ecc_uncorrectable;  // pulse
  logic [GLB_GROW_W-1:0] ecc_addr;  // row of that error

  modport glb(output init_done, ecc_corrected, ecc_uncorrectable, ecc_addr);
  modport csr(input init_done, ecc_corrected, ecc_uncorrectable, ecc_addr);
endinterface
