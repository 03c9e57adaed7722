rtl/common/jlb_pkg.sv
rtl/snet/jlb_snet_node.sv
rtl/ep/jlb_ep_link.sv
dv/formal/snet_ring/jlb_snet_ring_group_formal.sv
dv/tb/ring/tb_ring_group_proof.sv
