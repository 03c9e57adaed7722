rtl/common/jlb_pkg.sv
rtl/mbist/jlb_mbist_fail_fifo.sv
rtl/mbist/jlb_mbist_log.sv
rtl/mbist/jlb_mbist.sv
rtl/mbist/jlb_bisr.sv
