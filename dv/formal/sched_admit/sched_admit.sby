[options]
mode prove
# Unbounded, by k-induction of depth 8
depth 8

[engines]
smtbmc yices

[script]
read_slang --top jlb_sched_admit_formal -DFORMAL jlb_pkg.sv jlb_sched_pkg.sv jlb_sched_admit.sv jlb_sched_admit_formal.sv
prep -top jlb_sched_admit_formal
memory_map
opt -full
splitcells
splitnets
opt -full
opt_clean

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/sched/jlb_sched_pkg.sv
../../../rtl/sched/jlb_sched_admit.sv
jlb_sched_admit_formal.sv
