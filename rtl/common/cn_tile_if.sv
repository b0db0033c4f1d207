// Compute-tile control between the command processor and one node, or a node and one of its units.
interface cn_tile_if;
  import cn_pkg::*;

  logic        start;  // pulse, tile begins
  logic        half;  // streaming-region half of this tile
  logic        first;  // first tile of a GLB-level reduction
  logic        last;  // last tile of a GLB-level reduction
  logic [7:0]  rank;  // i0 + n0 * i1 over tile levels 0 and 1
  // The plain name is kept because the simulator renames C++ words itself.
  /* verilator lint_off SYMRSVDWORD */
  logic        abort;  // pulse, flush the tile
  /* verilator lint_on SYMRSVDWORD */
  logic [31:0] watchdog_limit;  // cycles without progress, 0 disables
  logic        done;  // pulse, tile ended or flush finished
  logic        fault;  // pulse, tile poisoned or watchdog
  cn_fault_e   fault_code;
  logic        empty;  // sources hold every credit, buffers and links empty

  modport cmd(output start, half, first, last, rank, abort, watchdog_limit, input done, fault, fault_code, empty);
  modport unit(input start, half, first, last, rank, abort, watchdog_limit, output done, fault, fault_code, empty);
endinterface
