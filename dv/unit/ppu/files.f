+incdir+dv/unit
rtl/common/cn_pkg.sv
rtl/common/cn_cfg_if.sv
rtl/common/cn_tile_if.sv
rtl/common/cn_drain_if.sv
rtl/common/cn_glb_port_if.sv
rtl/common/cn_fifo.sv
rtl/common/cn_fp32_add.sv
rtl/common/cn_fifo_checker.sv
rtl/ppu/cn_ppu_pkg.sv
rtl/ppu/cn_ppu_cfg.sv
rtl/ppu/cn_ppu_nest.sv
rtl/ppu/cn_ppu_lane.sv
rtl/ppu/cn_ppu_float_lane.sv
rtl/ppu/cn_ppu_word.sv
rtl/ppu/cn_ppu_param.sv
rtl/ppu/cn_ppu_out.sv
rtl/ppu/cn_ppu_pool_lane.sv
rtl/ppu/cn_ppu_pool.sv
rtl/ppu/cn_ppu.sv
rtl/ppu/cn_ppu_checker.sv
rtl/ppu/cn_ppu_out_checker.sv
rtl/ppu/cn_ppu_word_checker.sv
dv/unit/ppu/tb_ppu_ref_pkg.sv
dv/unit/ppu/tb_ppu.sv
