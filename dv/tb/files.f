+define+CN_TB_PSUM_CREDIT
-f rtl/cn_checkers.f
+incdir+dv/tb
dv/tb/cn_tb.vlt
dv/tb/cn_tb_clock_if.sv
dv/tb/cn_tb_axi_if.sv
dv/tb/cn_tb_axil_if.sv
dv/tb/cn_tb_sem_if.sv
dv/tb/cn_tb_pkg.sv
dv/tb/cn_tb_port_checker.sv
dv/tb/tb_top.sv
