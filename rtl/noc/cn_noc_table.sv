// Routing-table decode: the destinations that one node's source feeds.
module cn_noc_table
  import cn_pkg::*;
#(
    parameter int unsigned NODE  = 0,
    parameter int unsigned NODES = MAX_NODES
) (
    input  logic [     31:0] table_word,  // bits [4d+3:4d] describe destination d
    output logic [NODES-1:0] dest
);

  // Entries of destinations beyond the mesh are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] entries;
  /* verilator lint_on UNUSEDSIGNAL */

  assign entries = table_word;

  always_comb begin
    for (int d = 0; d < NODES; d++) begin
      dest[d] = entries[4*d+3] && (entries[4*d+:NODE_ID_W] == NODE_ID_W'(NODE));
    end
  end

endmodule
