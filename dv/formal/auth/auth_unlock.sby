[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top jlb_auth_unlock_formal -DFORMAL jlb_pkg.sv jlb_auth_pkg.sv jlb_present80.sv jlb_auth_engine.sv jlb_auth_unlock_formal.sv
prep -top jlb_auth_unlock_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/auth/jlb_auth_pkg.sv
../../../rtl/auth/jlb_present80.sv
../../../rtl/auth/jlb_auth_engine.sv
jlb_auth_engine_inst.svh
jlb_auth_unlock_formal.sv
