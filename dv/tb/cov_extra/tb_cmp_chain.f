rtl/common/jlb_pkg.sv
rtl/common/jlb_tables_pkg.sv
rtl/dp/jlb_cmp_compactor.sv
rtl/dp/jlb_cmp_misr.sv
rtl/dp/jlb_cmp_fail_fifo.sv
rtl/dp/jlb_cmp_chain.sv
rtl/dp/jlb_cmp.sv
rtl/chk/jlb_cmp_chk.sv
dv/tb/cov_extra/tb_cmp_chain.sv
