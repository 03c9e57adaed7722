rtl/chk/jlb_mbist_chk.sv
rtl/chk/jlb_bisr_chk.sv
