rtl/common/cn_pkg.sv
rtl/dma/cn_dma_pkg.sv
rtl/ppu/cn_ppu_pkg.sv
rtl/common/cn_axi_if.sv
rtl/common/cn_axil_if.sv
rtl/common/cn_cfg_if.sv
rtl/common/cn_csr_if.sv
rtl/common/cn_drain_if.sv
rtl/common/cn_fetch_if.sv
rtl/common/cn_glb_dma_if.sv
rtl/common/cn_glb_port_if.sv
rtl/common/cn_glb_slice_if.sv
rtl/common/cn_glb_status_if.sv
rtl/common/cn_perf_if.sv
rtl/common/cn_load_if.sv
rtl/common/cn_noc_port_if.sv
rtl/common/cn_psum_in_if.sv
rtl/common/cn_sem_if.sv
rtl/common/cn_store_if.sv
rtl/common/cn_tile_if.sv
rtl/common/cn_fifo.sv
rtl/common/cn_fp32_add.sv
rtl/common/cn_loop_nest.sv
rtl/common/cn_ram_1r1w.sv
rtl/common/cn_ram_sp.sv
rtl/common/cn_secded_dec.sv
rtl/common/cn_secded_enc.sv
rtl/csr/cn_csr.sv
rtl/csr/cn_csr_axil.sv
rtl/csr/cn_csr_counters.sv
rtl/csr/cn_csr_glb.sv
rtl/csr/cn_csr_perf.sv
rtl/csr/cn_csr_rings.sv
rtl/csr/cn_csr_sem.sv
rtl/cmd/cn_cmd.sv
rtl/cmd/cn_cmd_commit.sv
rtl/cmd/cn_cmd_context.sv
rtl/cmd/cn_cmd_early.sv
rtl/cmd/cn_cmd_front.sv
rtl/cmd/cn_cmd_layer.sv
rtl/cmd/cn_cmd_route.sv
rtl/cmd/cn_cmd_save.sv
rtl/cmd/cn_cmd_sched.sv
rtl/cmd/cn_cmd_store.sv
rtl/cmd/cn_cmd_sync.sv
rtl/cmd/cn_cmd_tiles.sv
rtl/dma/cn_dma.sv
rtl/dma/cn_dma_cfg.sv
rtl/dma/cn_dma_load_ctrl.sv
rtl/dma/cn_dma_load_seq.sv
rtl/dma/cn_dma_read_issue.sv
rtl/dma/cn_dma_realign.sv
rtl/dma/cn_dma_rob.sv
rtl/dma/cn_dma_row_queue.sv
rtl/dma/cn_dma_store_align.sv
rtl/dma/cn_dma_store_ctrl.sv
rtl/dma/cn_dma_store_read.sv
rtl/dma/cn_dma_stream_setup.sv
rtl/dma/cn_dma_walk.sv
rtl/dma/cn_dma_write.sv
rtl/glb/cn_glb.sv
rtl/glb/cn_glb_fabric.sv
rtl/glb/cn_glb_fabric_node.sv
rtl/glb/cn_glb_queue.sv
rtl/noc/cn_inoc.sv
rtl/noc/cn_noc_credit.sv
rtl/noc/cn_noc_pair.sv
rtl/noc/cn_noc_router.sv
rtl/noc/cn_noc_source.sv
rtl/noc/cn_noc_table.sv
rtl/noc/cn_noc_tile_ctrl.sv
rtl/noc/cn_pnoc.sv
rtl/noc/cn_psum_queue.sv
rtl/noc/cn_psum_reader.sv
rtl/noc/cn_psum_writer.sv
rtl/noc/cn_wnoc.sv
rtl/mac/cn_fp8_mul.sv
rtl/mac/cn_mac.sv
rtl/cluster/cn_cluster.sv
rtl/cluster/cn_cluster_cfg.sv
rtl/cluster/cn_cluster_drain.sv
rtl/cluster/cn_cluster_float_add.sv
rtl/cluster/cn_cluster_fill.sv
rtl/cluster/cn_cluster_seq.sv
rtl/cluster/cn_pe.sv
rtl/cluster/cn_pe_rf.sv
rtl/ppu/cn_ppu.sv
rtl/ppu/cn_ppu_cfg.sv
rtl/ppu/cn_ppu_lane.sv
rtl/ppu/cn_ppu_float_lane.sv
rtl/ppu/cn_ppu_nest.sv
rtl/ppu/cn_ppu_out.sv
rtl/ppu/cn_ppu_pool_lane.sv
rtl/ppu/cn_ppu_pool.sv
rtl/ppu/cn_ppu_param.sv
rtl/ppu/cn_ppu_word.sv
rtl/top/cn_node.sv
rtl/top/cn_top.sv
