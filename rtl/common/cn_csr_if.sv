// Register state shared by the control and status unit and the command processor.
interface cn_csr_if;
  import cn_pkg::*;

  // ---- registers to the command processor -----------------------------------
  logic                                  enable;
  logic                                  halt;
  logic                                  glb_ready;  // ECC initialization sweep finished
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0]  ring_base;
  logic [NUM_RINGS-1:0][           3:0]  ring_size_log2;
  logic [NUM_RINGS-1:0][RING_IDX_W-1:0]  ring_head;
  // The command processor polls head against tail, and the save areas serve
  // preemption, which is not built yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_RINGS-1:0]                  doorbell;  // pulse, head written
  logic [NUM_RINGS-1:0]                  ring_clear;  // pulse, host cleared a fault
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0]  ring_save;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          31:0]                 tile_limit;  // active copies
  logic [          31:0]                 watchdog_limit;
  logic [NUM_SEMS-1:0][7:0]              sem_count;
  logic [NUM_SEMS-1:0]                   sem_faulted;
  logic                                  sem_signal_ready;
  logic                                  sem_take_done;  // the requested count was subtracted

  // ---- command processor state to the registers ------------------------------
  logic [NUM_RINGS-1:0][RING_IDX_W-1:0]  ring_tail;
  cn_ring_state_e [NUM_RINGS-1:0]        ring_state;
  logic                                  commit;  // pulse, shadows become active
  logic [RING_ID_W-1:0]                  commit_ring;
  logic                                  idle;
  logic                                  fault_valid;  // pulse
  cn_fault_e                             fault_code;
  logic [RING_ID_W-1:0]                  fault_ring;
  logic [AXI_ADDR_W-1:0]                 fault_desc;
  logic [AXI_ADDR_W-1:0]                 fault_addr;
  logic [NUM_RINGS-1:0]                  ring_done;  // pulse, entry with its interrupt flag completed
  logic                                  tile_overrun;  // pulse
  logic                                  layer_done;  // pulse
  logic                                  tile_done;  // pulse
  logic [MAX_NODES-1:0]                  cluster_busy;  // per cycle, a compute tile runs there
  logic                                  sem_signal_valid;  // SIGNAL entry increment
  logic [1:0]                            sem_signal_dest;
  logic [3:0]                            sem_signal_index;
  logic                                  sem_take_valid;  // WAIT entry subtraction
  logic [3:0]                            sem_take_index;
  logic [7:0]                            sem_take_count;
  logic [NUM_RINGS-1:0]                  ctx_valid;  // context record of a preempted layer
  logic [NUM_RINGS-1:0]                  ctx_saved;  // its save area holds the psum rows
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0]  ctx_desc;
  logic [NUM_RINGS-1:0][31:0]            ctx_tile;
  logic [NUM_RINGS-1:0][RING_IDX_W-1:0]  ctx_index;
  logic                                  stall_load;  // per cycle, the next tile waits for its load only
  logic                                  stall_store;  // per cycle, the next tile waits for a store to read the GLB

  modport csr(
      output enable, halt, glb_ready, ring_base, ring_size_log2, ring_head, doorbell, ring_clear, ring_save,
      tile_limit, watchdog_limit, sem_count, sem_faulted, sem_signal_ready, sem_take_done,
      input ring_tail, ring_state, commit, commit_ring, idle, fault_valid, fault_code, fault_ring, fault_desc, fault_addr,
      ring_done, tile_overrun, layer_done, tile_done, cluster_busy, sem_signal_valid, sem_signal_dest,
      sem_signal_index, sem_take_valid, sem_take_index, sem_take_count, ctx_valid, ctx_saved, ctx_desc, ctx_tile, ctx_index,
      stall_load, stall_store
  );
  modport cmd(
      input enable, halt, glb_ready, ring_base, ring_size_log2, ring_head, doorbell, ring_clear, ring_save,
      tile_limit, watchdog_limit, sem_count, sem_faulted, sem_signal_ready, sem_take_done,
      output ring_tail, ring_state, commit, commit_ring, idle, fault_valid, fault_code, fault_ring, fault_desc, fault_addr,
      ring_done, tile_overrun, layer_done, tile_done, cluster_busy, sem_signal_valid, sem_signal_dest,
      sem_signal_index, sem_take_valid, sem_take_index, sem_take_count, ctx_valid, ctx_saved, ctx_desc, ctx_tile, ctx_index,
      stall_load, stall_store
  );
endinterface
