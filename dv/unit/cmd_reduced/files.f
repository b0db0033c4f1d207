-f dv/unit/cmd/files.f
dv/unit/cmd_reduced/tb_cmd_reduced.sv
