+incdir+dv/unit
rtl/common/cn_pkg.sv
rtl/common/cn_cfg_if.sv
rtl/common/cn_tile_if.sv
rtl/common/cn_noc_port_if.sv
rtl/common/cn_psum_in_if.sv
rtl/common/cn_drain_if.sv
rtl/common/cn_fifo.sv
rtl/common/cn_fp32_add.sv
rtl/common/cn_loop_nest.sv
rtl/common/cn_ram_1r1w.sv
rtl/mac/cn_fp8_mul.sv
rtl/mac/cn_mac.sv
rtl/cluster/cn_pe_rf.sv
rtl/cluster/cn_pe.sv
rtl/cluster/cn_cluster_cfg.sv
rtl/cluster/cn_cluster_fill.sv
rtl/cluster/cn_cluster_seq.sv
rtl/cluster/cn_cluster_drain.sv
rtl/cluster/cn_cluster_float_add.sv
rtl/cluster/cn_cluster.sv
rtl/cluster/cn_pe_rf_checker.sv
rtl/cluster/cn_cluster_checker.sv
rtl/cluster/cn_cluster_float_add_checker.sv
dv/unit/tb_fp32.c
dv/unit/mac/tb_mac_fp.c
dv/unit/cluster/tb_cluster.sv
dv/unit/cluster_reduced/tb_cluster_reduced.sv
