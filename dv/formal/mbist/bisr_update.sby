[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top jlb_bisr_formal -DFORMAL jlb_pkg.sv jlb_bisr.sv jlb_bisr_formal.sv
prep -top jlb_bisr_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/mbist/jlb_bisr.sv
jlb_bisr_formal.sv
