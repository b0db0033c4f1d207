`verilator_config
// The harness drives every member of the shared interfaces, and the network stops read only some of them.
lint_off -rule UNUSEDSIGNAL -file "*cn_tile_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*cn_cfg_if.sv"
// The package serves the whole instance, and this harness uses a part of it.
lint_off -rule UNUSEDPARAM -file "*cn_pkg.sv"
// At a 2 x 2 mesh the credit wires of nodes 4 to 7 do not exist.
lint_off -rule UNUSEDSIGNAL -file "*cn_pnoc.sv" -match "*credit_in*"
