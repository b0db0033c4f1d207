+incdir+dv/unit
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
rtl/noc/cn_noc_source.sv
rtl/noc/cn_noc_pair.sv
rtl/noc/cn_wnoc.sv
rtl/noc/cn_inoc.sv
rtl/noc/cn_psum_queue.sv
rtl/noc/cn_psum_reader.sv
rtl/noc/cn_psum_writer.sv
rtl/noc/cn_pnoc.sv
rtl/noc/cn_noc_router_checker.sv
rtl/noc/cn_noc_credit_checker.sv
rtl/noc/cn_noc_source_checker.sv
rtl/noc/cn_psum_checker.sv
rtl/noc/cn_psum_reader_checker.sv
dv/unit/noc/tb_noc_mesh.sv
dv/unit/noc/tb_noc.sv
