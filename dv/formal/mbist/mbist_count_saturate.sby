[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top jlb_mbist_log_formal -DFORMAL jlb_pkg.sv jlb_mbist_fail_fifo.sv jlb_mbist_log.sv jlb_mbist_log_formal.sv
prep -top jlb_mbist_log_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/mbist/jlb_mbist_fail_fifo.sv
../../../rtl/mbist/jlb_mbist_log.sv
jlb_mbist_log_formal.sv
