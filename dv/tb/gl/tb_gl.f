+incdir+dv/tb/top
rtl/common/jlb_pkg.sv
rtl/common/jlb_tables_pkg.sv
rtl/snet/jlb_snet_pkg.sv
rtl/sched/jlb_sched_pkg.sv
rtl/auth/jlb_auth_pkg.sv
dv/tb/gl/jlb_gl_node_probe.sv
dv/tb/gl/jlb_gl_ep_probe.sv
dv/tb/gl/jlb_gl_domain_probe.sv
dv/tb/gl/jlb_gl_host_probe.sv
dv/tb/gl/jlb_gl_sched_probe.sv
dv/tb/gl/jlb_gl_top.sv
