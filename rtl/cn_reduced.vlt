`verilator_config
// Meshes smaller than 2 x 4 leave the upper bits of the eight-entry node
// vectors without a node behind them.
lint_off -rule UNUSEDSIGNAL -file "*cn_cmd.sv" -match "*'tile_abort'*"
lint_off -rule UNUSEDSIGNAL -file "*cn_cmd.sv" -match "*'node_mask'*"
lint_off -rule UNUSEDSIGNAL -file "*cn_pnoc.sv" -match "*'credit_in'*"
