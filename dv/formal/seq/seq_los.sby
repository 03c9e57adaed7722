# Bounded: depth 30 covers the reset cycle, START, the lead-in and three
# whole LOS patterns at the longest setting of the harness (L = 3, D = 2,
# S = 2, first shift pulse by step 5 and 8 cycles a pattern), so the pattern
# time is checked at least twice at every setting
[options]
mode bmc
depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang --top jlb_seq_formal -DFORMAL jlb_pkg.sv jlb_seq.sv jlb_seq_formal.sv
prep -top jlb_seq_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/dp/jlb_seq.sv
jlb_seq_formal.sv
