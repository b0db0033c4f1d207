// Router selects and legality of one plane's routing table, derived by dimension-ordered routing.
module cn_noc_formal_route
  import cn_pkg::*;
#(
    parameter int unsigned MESH_ROWS = 2,
    parameter int unsigned MESH_COLS = 2,
    parameter bit UNICAST = 1'b0,  // psum plane: one destination per source, never the source itself
    localparam int unsigned NODES = MESH_ROWS * MESH_COLS
) (
    input  logic           [     31:0]                table_word,
    input  logic           [NODES-1:0]                node_mask,
    output logic           [NODES-1:0]                entry_valid,
    output logic           [NODES-1:0][NODE_ID_W-1:0] entry_source,
    output cn_router_sel_t [NODES-1:0]                router_sel,
    output logic                                      legal
);

  localparam int unsigned NODE_W = $clog2(NODES);

  function automatic int unsigned row_of(input int unsigned node);
    return node / MESH_COLS;
  endfunction

  function automatic int unsigned col_of(input int unsigned node);
    return node % MESH_COLS;
  endfunction

  function automatic logic between(input int unsigned value, input int unsigned a, input int unsigned b);
    return (value >= a && value <= b) || (value <= a && value >= b);
  endfunction

  // TABLE ENTRIES
  logic in_mask;
  logic unicast_ok;

  always_comb begin
    in_mask = 1'b1;
    unicast_ok = 1'b1;
    for (int d = 0; d < MAX_NODES; d++) begin
      if (d >= NODES) begin
        if (table_word[4*d+3]) in_mask = 1'b0;
      end else begin
        entry_valid[d]  = table_word[4*d+3];
        entry_source[d] = table_word[4*d+:NODE_ID_W];
        if (entry_valid[d] && (!node_mask[d] || entry_source[d] >= NODE_ID_W'(NODES) ||
                               !node_mask[entry_source[d][NODE_W-1:0]])) begin
          in_mask = 1'b0;
        end
      end
    end
    for (int d = 0; d < NODES; d++) begin
      if (entry_valid[d] && entry_source[d] == NODE_ID_W'(d)) unicast_ok = 1'b0;
      for (int e = 0; e < d; e++) begin
        if (entry_valid[d] && entry_valid[e] && entry_source[d] == entry_source[e]) unicast_ok = 1'b0;
      end
    end
  end

  // ROUTES
  // Along the source row to the destination column, then along that column.
  // A node on a route takes the word from the side facing the source.
  logic [NODES-1:0][NUM_DIRS-1:0][NODES-1:0] users;  // sources needing each router output
  logic conflict;

  always_comb begin
    users = '0;
    router_sel = '0;
    for (int d = 0; d < NODES; d++) begin
      for (int s = 0; s < NODES; s++) begin
        for (int n = 0; n < NODES; n++) begin
          int unsigned output_dir;
          cn_route_sel_e input_sel;
          logic on_row;
          logic on_col;
          on_row = row_of(n) == row_of(s) && between(col_of(n), col_of(s), col_of(d));
          on_col = col_of(n) == col_of(d) && between(row_of(n), row_of(s), row_of(d));

          if (n == d) output_dir = DIR_L;
          else if (on_row && col_of(n) != col_of(d)) output_dir = (col_of(d) > col_of(s)) ? DIR_E : DIR_W;
          else output_dir = (row_of(d) > row_of(s)) ? DIR_S : DIR_N;

          if (n == s) input_sel = SEL_LOCAL;
          else if (on_row) input_sel = (col_of(d) > col_of(s)) ? SEL_WEST : SEL_EAST;
          else input_sel = (row_of(d) > row_of(s)) ? SEL_NORTH : SEL_SOUTH;

          if (entry_valid[d] && entry_source[d] == NODE_ID_W'(s) && (on_row || on_col)) begin
            users[n][output_dir][s] = 1'b1;
            router_sel[n][3*output_dir+:3] = input_sel;
          end
        end
      end
    end
  end

  always_comb begin
    conflict = 1'b0;
    for (int n = 0; n < NODES; n++) begin
      for (int o = 0; o < NUM_DIRS; o++) begin
        if ($countones(users[n][o]) > 1) conflict = 1'b1;
      end
    end
  end

  assign legal = in_mask && !conflict && (unicast_ok || !UNICAST);

endmodule
