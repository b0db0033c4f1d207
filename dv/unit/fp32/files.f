+incdir+dv/unit
rtl/common/cn_fp32_add.sv
dv/unit/tb_fp32.c
dv/unit/fp32/tb_fp32.sv
