-f rtl/mbist/mbist.f
-f rtl/chk/mbist_chk.f
dv/tb/mbist/tb_bisr.sv
