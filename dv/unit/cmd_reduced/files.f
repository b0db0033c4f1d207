+incdir+dv/unit
rtl/common/cn_pkg.sv
rtl/common/cn_csr_if.sv
rtl/common/cn_fetch_if.sv
rtl/common/cn_load_if.sv
rtl/common/cn_store_if.sv
rtl/common/cn_cfg_if.sv
rtl/common/cn_tile_if.sv
rtl/common/cn_fifo.sv
rtl/cmd/cn_cmd_sched.sv
rtl/cmd/cn_cmd_route.sv
rtl/cmd/cn_cmd_save.sv
rtl/cmd/cn_cmd_early.sv
rtl/cmd/cn_cmd_store.sv
rtl/cmd/cn_cmd_commit.sv
rtl/cmd/cn_cmd_context.sv
rtl/cmd/cn_cmd_sync.sv
rtl/cmd/cn_cmd_front.sv
rtl/cmd/cn_cmd_layer.sv
rtl/cmd/cn_cmd_tiles.sv
rtl/cmd/cn_cmd.sv
rtl/cmd/cn_cmd_checker.sv
rtl/cmd/cn_cmd_bind.sv
dv/unit/cmd/tb_cmd.sv
dv/unit/cmd_reduced/tb_cmd_reduced.sv
