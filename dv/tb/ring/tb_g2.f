+incdir+dv/tb/ring
+incdir+dv/equiv
-f rtl/snet/snet.f
rtl/ep/jlb_ep_link.sv
rtl/chk/jlb_snet_host_chk.sv
rtl/chk/jlb_snet_node_chk.sv
rtl/chk/jlb_snet_ring_chk.sv
rtl/chk/jlb_ep_link_chk.sv
dv/tb/ring/tb_ring_pkg.sv
dv/tb/ring/tb_ring_regs.sv
dv/tb/ring/tb_ring_hold.sv
dv/tb/ring/tb_ring_g2.sv
