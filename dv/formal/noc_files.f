rtl/common/cn_pkg.sv
rtl/common/cn_cfg_if.sv
rtl/common/cn_tile_if.sv
rtl/common/cn_glb_port_if.sv
rtl/common/cn_noc_port_if.sv
rtl/common/cn_fifo.sv
rtl/common/cn_loop_nest.sv
rtl/noc/cn_noc_router.sv
rtl/noc/cn_noc_credit.sv
rtl/noc/cn_noc_table.sv
rtl/noc/cn_noc_tile_ctrl.sv
rtl/noc/cn_noc_source.sv
rtl/noc/cn_noc_pair.sv
rtl/noc/cn_wnoc.sv
rtl/noc/cn_inoc.sv
dv/formal/cn_noc_credit_props.sv
dv/formal/cn_noc_formal_route.sv
dv/formal/cn_noc_formal.sv
