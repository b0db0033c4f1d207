+incdir+dv/unit
rtl/common/cn_pkg.sv
rtl/common/cn_glb_dma_if.sv
rtl/common/cn_glb_port_if.sv
rtl/common/cn_glb_slice_if.sv
rtl/common/cn_glb_status_if.sv
rtl/common/cn_ram_sp.sv
rtl/common/cn_secded_enc.sv
rtl/common/cn_secded_dec.sv
rtl/glb/cn_glb_queue.sv
rtl/glb/cn_glb.sv
rtl/glb/cn_glb_fabric_node.sv
rtl/glb/cn_glb_fabric.sv
rtl/glb/cn_glb_queue_checker.sv
rtl/glb/cn_glb_checker.sv
rtl/glb/cn_glb_fabric_node_checker.sv
rtl/glb/cn_glb_fabric_checker.sv
dv/unit/glb/tb_glb_env.sv
dv/unit/glb/tb_glb.sv
