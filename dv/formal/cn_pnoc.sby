[options]
mode bmc
timeout 3600
depth 13

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -G GLB_PATHS=0 --top cn_pnoc_formal cn_pkg.sv cn_cfg_if.sv cn_tile_if.sv cn_glb_port_if.sv cn_noc_port_if.sv cn_psum_in_if.sv cn_drain_if.sv cn_fifo.sv cn_loop_nest.sv cn_noc_router.sv cn_noc_credit.sv cn_noc_table.sv cn_noc_tile_ctrl.sv cn_psum_queue.sv cn_psum_reader.sv cn_psum_writer.sv cn_pnoc.sv cn_noc_credit_props.sv cn_noc_formal_route.sv cn_pnoc_formal.sv
prep -top cn_pnoc_formal

[files]
rtl/common/cn_pkg.sv
rtl/common/cn_cfg_if.sv
rtl/common/cn_tile_if.sv
rtl/common/cn_glb_port_if.sv
rtl/common/cn_noc_port_if.sv
rtl/common/cn_psum_in_if.sv
rtl/common/cn_drain_if.sv
rtl/common/cn_fifo.sv
rtl/common/cn_loop_nest.sv
rtl/noc/cn_noc_router.sv
rtl/noc/cn_noc_credit.sv
rtl/noc/cn_noc_table.sv
rtl/noc/cn_noc_tile_ctrl.sv
rtl/noc/cn_psum_queue.sv
rtl/noc/cn_psum_reader.sv
rtl/noc/cn_psum_writer.sv
rtl/noc/cn_pnoc.sv
dv/formal/cn_noc_credit_props.sv
dv/formal/cn_noc_formal_route.sv
dv/formal/cn_pnoc_formal.sv
