// Per-cycle events from the nodes and the AXI4 master to the performance counters.
interface cn_perf_if;
  import cn_pkg::*;

  logic [MAX_NODES-1:0] step;  // a sequencer step issued
  logic [MAX_NODES-1:0] stall_input;  // a step waits for an iact or weight entry
  logic [MAX_NODES-1:0] stall_drain;  // a step waits for drain space or a psum entry
  logic                 read_issue;  // AR handshake
  logic                 read_beat;  // R handshake
  logic                 read_finish;  // R handshake of a last beat
  logic                 write_beat;  // W handshake
  logic                 glb_write;  // a DMA row write accepted by the GLB

  modport source(output step, stall_input, stall_drain, read_issue, read_beat, read_finish, write_beat,
                 glb_write);
  modport csr(input step, stall_input, stall_drain, read_issue, read_beat, read_finish, write_beat, glb_write);
endinterface
