-f rtl/mbist/mbist.f
-f rtl/chk/mbist_chk.f
dv/tb/mbist/tb_mbist.sv
dv/tb/mbist/tb_mbist_sat.sv
