-f dv/unit/cluster/files.f
dv/unit/cluster_reduced/tb_cluster_reduced.sv
