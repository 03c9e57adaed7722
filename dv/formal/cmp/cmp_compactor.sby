[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top jlb_cmp_compactor_formal -DFORMAL jlb_pkg.sv jlb_tables_pkg.sv jlb_cmp_compactor.sv jlb_cmp_compactor_formal.sv
prep -top jlb_cmp_compactor_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/common/jlb_tables_pkg.sv
../../../rtl/dp/jlb_cmp_compactor.sv
jlb_cmp_compactor_formal.sv
