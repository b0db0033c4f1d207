// Attaches the node completion checker to every cn_node.
bind cn_node cn_node_checker #(
    .UNITS(UNITS)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .tile_start(tile.start),
    .tile_abort(tile.abort),
    .tile_done (tile.done),
    .unit_done (unit_done)
);
