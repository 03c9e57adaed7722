[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top jlb_req_len_win_formal -DFORMAL jlb_pkg.sv jlb_snet_pkg.sv jlb_snet_host_window.sv jlb_req_len_win_formal.sv
prep -top jlb_req_len_win_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/snet/jlb_snet_pkg.sv
../../../rtl/snet/jlb_snet_host_window.sv
jlb_req_len_win_formal.sv
