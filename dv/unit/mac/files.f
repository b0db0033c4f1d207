rtl/common/cn_pkg.sv
rtl/mac/cn_mac.sv
dv/unit/mac/tb_mac.sv
