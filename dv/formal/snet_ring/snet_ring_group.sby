[options]
mode bmc
depth 34

[engines]
abc bmc3

[script]
read_slang --top jlb_snet_ring_group_formal -DFORMAL jlb_pkg.sv jlb_snet_node.sv jlb_ep_link.sv jlb_snet_ring_group_formal.sv
prep -top jlb_snet_ring_group_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/snet/jlb_snet_node.sv
../../../rtl/ep/jlb_ep_link.sv
jlb_snet_ring_group_formal.sv
