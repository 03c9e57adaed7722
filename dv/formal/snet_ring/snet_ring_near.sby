[options]
mode bmc
depth 37

[engines]
abc bmc3

[script]
read_slang --top jlb_snet_ring_formal -G ActivePort=0 -DFORMAL jlb_pkg.sv jlb_snet_pkg.sv jlb_crc16.sv jlb_snet_host_window.sv jlb_snet_host_tx.sv jlb_snet_host_rx.sv jlb_snet_host.sv jlb_snet_node.sv jlb_ep_link.sv jlb_snet_ring_formal.sv
prep -top jlb_snet_ring_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/snet/jlb_snet_pkg.sv
../../../rtl/snet/jlb_crc16.sv
../../../rtl/snet/jlb_snet_host_window.sv
../../../rtl/snet/jlb_snet_host_tx.sv
../../../rtl/snet/jlb_snet_host_rx.sv
../../../rtl/snet/jlb_snet_host.sv
../../../rtl/snet/jlb_snet_node.sv
../../../rtl/ep/jlb_ep_link.sv
jlb_snet_ring_formal.sv
