// Router select derivation from the routing tables, one destination per cycle.
module cn_cmd_route
  import cn_pkg::*;
#(
    parameter int unsigned NODES     = 8,
    parameter int unsigned MESH_ROWS = 2,
    parameter int unsigned MESH_COLS = 4
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           start,       // pulse, tables are stable until done
    input  logic           [NUM_PLANES-1:0][         31:0] table_word,
    output logic                                           busy,
    output logic                                           done,        // pulse
    output logic                                           conflict,    // valid with done
    output cn_router_sel_t [NUM_PLANES-1:0][MAX_NODES-1:0] router_sel
);

  localparam int unsigned PLANE_W = $clog2(NUM_PLANES);

  if (NODES != MESH_ROWS * MESH_COLS || NODES > MAX_NODES) begin : g_bad_mesh
    $error("mesh of %0d x %0d does not hold %0d nodes", MESH_ROWS, MESH_COLS, NODES);
  end

  // MESH COORDINATES
  typedef logic [NODE_ID_W-1:0] coord_t;

  function automatic coord_t row_of(input int unsigned node);
    return coord_t'(node / MESH_COLS);
  endfunction

  function automatic coord_t col_of(input int unsigned node);
    return coord_t'(node % MESH_COLS);
  endfunction

  coord_t [MAX_NODES-1:0] node_row;
  coord_t [MAX_NODES-1:0] node_col;

  for (genvar n = 0; n < MAX_NODES; n++) begin : g_coord
    assign node_row[n] = row_of(n);
    assign node_col[n] = col_of(n);
  end

  // WALK OVER PLANES AND DESTINATIONS
  logic [  PLANE_W-1:0] plane;
  logic [NODE_ID_W-1:0] dest;
  logic                 last_step;
  logic [          3:0] entry;
  logic                 entry_valid;
  logic [NODE_ID_W-1:0] source;

  assign last_step   = plane == PLANE_W'(NUM_PLANES - 1) && dest == NODE_ID_W'(NODES - 1);
  assign entry       = table_word[plane][4*dest+:4];
  assign entry_valid = entry[3];
  assign source      = entry[2:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      done  <= 1'b0;
      plane <= '0;
      dest  <= '0;
    end else begin
      done <= busy && last_step;
      if (start) begin
        busy  <= 1'b1;
        plane <= '0;
        dest  <= '0;
      end else if (busy) begin
        if (last_step) begin
          busy <= 1'b0;
        end else if (dest == NODE_ID_W'(NODES - 1)) begin
          dest  <= '0;
          plane <= plane + 1'b1;
        end else begin
          dest <= dest + 1'b1;
        end
      end
    end
  end

  // PATH OF ONE ROUTE
  // Dimension-ordered: along the source row to the destination column, then
  // along that column. need[n][o] marks router output o of node n on the path.
  logic [MAX_NODES-1:0][NUM_DIRS-1:0] need;
  cn_route_sel_e [MAX_NODES-1:0] path_input;

  always_comb begin
    coord_t source_row;
    coord_t source_col;
    coord_t dest_row;
    coord_t dest_col;
    source_row = node_row[source];
    source_col = node_col[source];
    dest_row   = node_row[dest];
    dest_col   = node_col[dest];
    for (int n = 0; n < MAX_NODES; n++) begin
      logic on_row;
      logic on_col;
      on_row = node_row[n] == source_row &&
          ((node_col[n] >= source_col && node_col[n] <= dest_col) ||
           (node_col[n] <= source_col && node_col[n] >= dest_col));
      on_col = node_col[n] == dest_col &&
          ((node_row[n] >= source_row && node_row[n] <= dest_row) ||
           (node_row[n] <= source_row && node_row[n] >= dest_row));
      need[n] = '0;
      path_input[n] = SEL_NONE;
      if (entry_valid && n < NODES && (on_row || on_col)) begin
        if (NODE_ID_W'(n) == source) path_input[n] = SEL_LOCAL;
        else if (on_row && node_col[n] != source_col) path_input[n] = (dest_col > source_col) ? SEL_WEST : SEL_EAST;
        else path_input[n] = (dest_row > source_row) ? SEL_NORTH : SEL_SOUTH;

        if (NODE_ID_W'(n) == dest) need[n][DIR_L] = 1'b1;
        else if (on_row && node_col[n] != dest_col) need[n][(dest_col>source_col)?DIR_E : DIR_W] = 1'b1;
        else need[n][(dest_row>source_row)?DIR_S : DIR_N] = 1'b1;
      end
    end
  end

  // OWNERS AND SELECTS
  // owner_valid and owner hold the source that claimed each output on the current plane.
  logic [MAX_NODES-1:0][NUM_DIRS-1:0]                owner_valid;
  logic [MAX_NODES-1:0][NUM_DIRS-1:0][NODE_ID_W-1:0] owner;
  logic                                              clash;

  always_comb begin
    clash = 1'b0;
    for (int n = 0; n < MAX_NODES; n++) begin
      for (int o = 0; o < NUM_DIRS; o++) begin
        if (need[n][o] && owner_valid[n][o] && owner[n][o] != source) clash = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_valid <= '0;
      owner       <= '0;
      router_sel  <= '0;
      conflict    <= 1'b0;
    end else if (start) begin
      owner_valid <= '0;
      router_sel  <= '0;
      conflict    <= 1'b0;
    end else if (busy) begin
      if (clash) conflict <= 1'b1;
      for (int n = 0; n < MAX_NODES; n++) begin
        for (int o = 0; o < NUM_DIRS; o++) begin
          if (need[n][o]) begin
            owner_valid[n][o] <= 1'b1;
            owner[n][o] <= source;
            if (!owner_valid[n][o]) router_sel[plane][n][3*o+:3] <= path_input[n];
          end
        end
      end
      if (dest == NODE_ID_W'(NODES - 1)) owner_valid <= '0;
    end
  end

endmodule
