// Global-buffer health, error injection and scrub between the GLB fabric and the control and status unit.
interface cn_glb_status_if;
  import cn_pkg::*;

  logic                  init_done;
  logic [           4:0] ecc_corrected;  // corrected reads this cycle, all banks
  logic                  ecc_uncorrectable;  // pulse
  logic [GLB_GROW_W-1:0] ecc_addr;  // row of that error

  // ---- error injection --------------------------------------------------------
  logic                  inject_arm;  // level, held until inject_fired
  logic [GLB_GROW_W-1:0] inject_row;
  logic [           1:0] inject_lane;
  logic [ECC_CODE_W-1:0] inject_mask;
  logic                  inject_fired;  // pulse

  // ---- scrub ------------------------------------------------------------------
  logic                  scrub_enable;
  logic [          23:0] scrub_interval;
  logic [ GLB_ROW_W-1:0] scrub_row;
  logic                  scrub_visit;
  logic                  scrub_pass;  // pulse, the walk wrapped to row 0
  logic [           4:0] scrub_corrected;  // rows written back this cycle
  logic [           4:0] scrub_uncorrectable;  // rows found uncorrectable this cycle
  logic [GLB_GROW_W-1:0] scrub_error_row;  // lowest of them

  modport glb(
      output init_done, ecc_corrected, ecc_uncorrectable, ecc_addr, inject_fired, scrub_row, scrub_visit,
      scrub_pass, scrub_corrected, scrub_uncorrectable, scrub_error_row,
      input inject_arm, inject_row, inject_lane, inject_mask, scrub_enable, scrub_interval
  );
  modport csr(
      input init_done, ecc_corrected, ecc_uncorrectable, ecc_addr, inject_fired, scrub_row, scrub_visit,
      scrub_pass, scrub_corrected, scrub_uncorrectable, scrub_error_row,
      output inject_arm, inject_row, inject_lane, inject_mask, scrub_enable, scrub_interval
  );
endinterface
