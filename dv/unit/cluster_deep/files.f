-f dv/unit/cluster/files.f
dv/unit/cluster_deep/tb_cluster_deep.sv
