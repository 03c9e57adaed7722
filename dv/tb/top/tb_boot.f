-f dv/tb/top/tb.f
dv/tb/top/tb_top_boot.sv
