# Bounded: depth 32. START comes at step 4 at the earliest. At the shortest
# LOS setting (L = 1, D = 1, S = 0) a session with windows of one pattern
# fills the chain buffer and holds a later window for a remove by step 18,
# and at the longest setting (L = 3, D = 2, S = 2 in LOC, 12 cycles a
# pattern) the first window compare of a chain session falls at step 27
[options]
mode bmc
depth 32

[engines]
smtbmc bitwuzla

[script]
read_slang --top jlb_chain_pairing_formal -DFORMAL jlb_pkg.sv jlb_tables_pkg.sv jlb_seq.sv jlb_cmp_compactor.sv jlb_cmp_misr.sv jlb_cmp_fail_fifo.sv jlb_cmp_chain.sv jlb_cmp.sv jlb_chain_pairing_formal.sv
prep -top jlb_chain_pairing_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/common/jlb_tables_pkg.sv
../../../rtl/dp/jlb_seq.sv
../../../rtl/dp/jlb_cmp_compactor.sv
../../../rtl/dp/jlb_cmp_misr.sv
../../../rtl/dp/jlb_cmp_fail_fifo.sv
../../../rtl/dp/jlb_cmp_chain.sv
../../../rtl/dp/jlb_cmp.sv
jlb_chain_pairing_formal.sv
