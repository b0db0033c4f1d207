+incdir+dv/unit
+define+CN_ASAP7_MACROS
rtl/common/cn_ram_sp.sv
dv/unit/ram/tb_ram.sv
