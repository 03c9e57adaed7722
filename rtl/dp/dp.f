rtl/common/jlb_pkg.sv
rtl/common/jlb_tables_pkg.sv
rtl/dp/jlb_prpg.sv
rtl/dp/jlb_seq.sv
rtl/dp/jlb_mask.sv
rtl/dp/jlb_cmp_compactor.sv
rtl/dp/jlb_cmp_misr.sv
rtl/dp/jlb_cmp_fail_fifo.sv
rtl/dp/jlb_cmp_chain.sv
rtl/dp/jlb_cmp.sv
rtl/dp/jlb_dp.sv
