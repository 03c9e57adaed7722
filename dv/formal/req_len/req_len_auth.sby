[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top jlb_req_len_auth_formal -DFORMAL jlb_pkg.sv jlb_auth_pkg.sv jlb_present80.sv jlb_auth_engine.sv jlb_req_len_mon.sv jlb_req_len_auth_formal.sv
prep -top jlb_req_len_auth_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/auth/jlb_auth_pkg.sv
../../../rtl/auth/jlb_present80.sv
../../../rtl/auth/jlb_auth_engine.sv
../auth/jlb_auth_engine_inst.svh
jlb_req_len_mon.sv
jlb_req_len_auth_formal.sv
