# Bounded: depth 40 covers a whole run of the harness's small memories (two
# cycles to the select, one select cycle, 24 operations and 6 drain cycles)
[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang --top jlb_mbist_order_formal -DFORMAL jlb_pkg.sv jlb_mbist_fail_fifo.sv jlb_mbist_log.sv jlb_mbist.sv jlb_mbist_order_formal.sv
prep -top jlb_mbist_order_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/mbist/jlb_mbist_fail_fifo.sv
../../../rtl/mbist/jlb_mbist_log.sv
../../../rtl/mbist/jlb_mbist.sv
jlb_mbist_order_formal.sv
