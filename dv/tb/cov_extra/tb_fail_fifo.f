rtl/common/jlb_pkg.sv
rtl/dp/jlb_cmp_fail_fifo.sv
rtl/chk/jlb_cmp_fail_fifo_chk.sv
dv/tb/cov_extra/tb_fail_fifo.sv
