[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top jlb_req_len_tx_formal -DFORMAL jlb_pkg.sv jlb_snet_pkg.sv jlb_crc16.sv jlb_snet_host_tx.sv jlb_req_len_tx_formal.sv
prep -top jlb_req_len_tx_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/snet/jlb_snet_pkg.sv
../../../rtl/snet/jlb_crc16.sv
../../../rtl/snet/jlb_snet_host_tx.sv
jlb_req_len_tx_formal.sv
