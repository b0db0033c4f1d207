// Configuration bus from the command processor to every unit's shadow registers.
interface cn_cfg_if;
  import cn_pkg::*;

  logic                  valid;
  logic [CFG_ADDR_W-1:0] addr;  // descriptor word index, or router select word
  logic [          31:0] data;
  logic                  commit_load;
  logic                  commit_compute;
  logic                  commit_store;

  modport master(output valid, addr, data, commit_load, commit_compute, commit_store);
  modport unit(input valid, addr, data, commit_load, commit_compute, commit_store);
endinterface
