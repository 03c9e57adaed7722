+incdir+dv/tb/ring
rtl/common/jlb_pkg.sv
rtl/snet/jlb_snet_node.sv
rtl/ep/jlb_ep_link.sv
rtl/chk/jlb_snet_node_chk.sv
rtl/chk/jlb_snet_ring_chk.sv
rtl/chk/jlb_ep_link_chk.sv
dv/tb/ring/tb_ring_pkg.sv
dv/tb/ring/tb_ring_fault.sv
dv/tb/ring/tb_ring_group.sv
