+incdir+dv/tb/ring
+incdir+dv/equiv
-f rtl/snet/snet.f
rtl/chk/jlb_snet_host_chk.sv
dv/tb/ring/tb_ring_pkg.sv
dv/tb/ring/tb_group_node.sv
dv/tb/ring/tb_ring_host_group.sv
