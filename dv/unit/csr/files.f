+incdir+dv/unit
rtl/common/cn_pkg.sv
rtl/common/cn_axil_if.sv
rtl/common/cn_csr_if.sv
rtl/common/cn_glb_status_if.sv
rtl/common/cn_perf_if.sv
rtl/common/cn_sem_if.sv
rtl/csr/cn_csr_sem.sv
rtl/csr/cn_csr_counters.sv
rtl/csr/cn_csr_perf.sv
rtl/csr/cn_csr_axil.sv
rtl/csr/cn_csr_rings.sv
rtl/csr/cn_csr_glb.sv
rtl/csr/cn_csr.sv
rtl/csr/cn_csr_checker.sv
rtl/csr/cn_csr_bind.sv
dv/unit/csr/cn_regs_dpi.c
dv/unit/csr/tb_csr.sv
