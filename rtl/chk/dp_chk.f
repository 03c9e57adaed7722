rtl/chk/jlb_seq_chk.sv
rtl/chk/jlb_prpg_chk.sv
rtl/chk/jlb_cmp_chk.sv
rtl/chk/jlb_cmp_fail_fifo_chk.sv
rtl/chk/jlb_dp_chk.sv
