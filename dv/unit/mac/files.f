+incdir+dv/unit
rtl/common/cn_pkg.sv
rtl/common/cn_fp32_add.sv
rtl/mac/cn_fp8_mul.sv
rtl/mac/cn_mac.sv
dv/unit/mac/tb_mac_fp.c
dv/unit/mac/tb_mac.sv
