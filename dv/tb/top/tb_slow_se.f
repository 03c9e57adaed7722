+define+JLB_TB_SCAN_EN_ONE_CYCLE=4'b1011
-f dv/tb/top/tb.f
