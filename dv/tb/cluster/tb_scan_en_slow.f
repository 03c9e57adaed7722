-f dv/tb/cluster/tb.f
dv/tb/cluster/tb_cluster_scan_en_slow.sv
