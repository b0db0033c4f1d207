[options]
mode prove
timeout 3600

[engines]
abc pdr

[script]
read_slang -DFORMAL --top cn_flush_formal cn_pkg.sv cn_fifo.sv cn_noc_router.sv cn_noc_credit.sv cn_noc_tile_ctrl.sv cn_cluster_fill.sv cn_fp32_add.sv cn_cluster_float_add.sv cn_cluster_drain.sv cn_noc_credit_props.sv cn_flush_formal.sv
prep -top cn_flush_formal

[files]
rtl/common/cn_pkg.sv
rtl/common/cn_fifo.sv
rtl/noc/cn_noc_router.sv
rtl/noc/cn_noc_credit.sv
rtl/noc/cn_noc_tile_ctrl.sv
rtl/cluster/cn_cluster_fill.sv
rtl/common/cn_fp32_add.sv
rtl/cluster/cn_cluster_float_add.sv
rtl/cluster/cn_cluster_drain.sv
dv/formal/cn_noc_credit_props.sv
dv/formal/cn_flush_formal.sv
