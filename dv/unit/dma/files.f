+incdir+dv/unit
rtl/common/cn_pkg.sv
rtl/dma/cn_dma_pkg.sv
rtl/common/cn_axi_if.sv
rtl/common/cn_fetch_if.sv
rtl/common/cn_load_if.sv
rtl/common/cn_store_if.sv
rtl/common/cn_cfg_if.sv
rtl/common/cn_glb_dma_if.sv
rtl/common/cn_fifo.sv
rtl/common/cn_fifo_checker.sv
rtl/common/cn_loop_nest.sv
rtl/common/cn_ram_sp.sv
rtl/dma/cn_dma_cfg.sv
rtl/dma/cn_dma_stream_setup.sv
rtl/dma/cn_dma_load_seq.sv
rtl/dma/cn_dma_load_ctrl.sv
rtl/dma/cn_dma_walk.sv
rtl/dma/cn_dma_read_issue.sv
rtl/dma/cn_dma_rob.sv
rtl/dma/cn_dma_row_queue.sv
rtl/dma/cn_dma_realign.sv
rtl/dma/cn_dma_store_ctrl.sv
rtl/dma/cn_dma_store_read.sv
rtl/dma/cn_dma_store_align.sv
rtl/dma/cn_dma_write.sv
rtl/dma/cn_dma.sv
rtl/dma/cn_dma_checker.sv
rtl/dma/cn_dma_rob_checker.sv
rtl/dma/cn_dma_row_queue_checker.sv
dv/unit/dma/tb_dma_axi_mem.sv
dv/unit/dma/tb_dma_glb.sv
dv/unit/dma/tb_dma.sv
