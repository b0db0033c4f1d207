-f rtl/cn_top.f
rtl/cluster/cn_cluster_checker.sv
rtl/cluster/cn_cluster_float_add_checker.sv
rtl/cluster/cn_pe_rf_checker.sv
rtl/cmd/cn_cmd_checker.sv
rtl/csr/cn_csr_checker.sv
rtl/dma/cn_dma_checker.sv
rtl/dma/cn_dma_rob_checker.sv
rtl/dma/cn_dma_row_queue_checker.sv
rtl/glb/cn_glb_checker.sv
rtl/glb/cn_glb_fabric_checker.sv
rtl/glb/cn_glb_fabric_node_checker.sv
rtl/glb/cn_glb_queue_checker.sv
rtl/noc/cn_noc_credit_checker.sv
rtl/noc/cn_noc_router_checker.sv
rtl/noc/cn_noc_source_checker.sv
rtl/noc/cn_psum_checker.sv
rtl/noc/cn_psum_reader_checker.sv
rtl/ppu/cn_ppu_checker.sv
rtl/ppu/cn_ppu_out_checker.sv
rtl/ppu/cn_ppu_word_checker.sv
rtl/common/cn_fifo_checker.sv
rtl/top/cn_node_checker.sv
rtl/cmd/cn_cmd_bind.sv
rtl/csr/cn_csr_bind.sv
rtl/top/cn_node_bind.sv
