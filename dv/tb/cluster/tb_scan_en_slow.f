+define+TB_CLUSTER_SCAN_EN_SLOW
-f dv/tb/cluster/tb.f
