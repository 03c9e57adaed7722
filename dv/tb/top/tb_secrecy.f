+incdir+dv/tb/top
-f rtl/top/top.f
rtl/chk/jlb_sync2_chk.sv
rtl/chk/jlb_rst_sync_chk.sv
rtl/chk/jlb_rst_sample_chk.sv
rtl/chk/jlb_cdc_hs_chk.sv
rtl/chk/jlb_fifo_chk.sv
rtl/chk/jlb_auth_chk.sv
rtl/chk/jlb_seq_chk.sv
rtl/chk/jlb_prpg_chk.sv
rtl/chk/jlb_cmp_chk.sv
rtl/chk/jlb_cmp_fail_fifo_chk.sv
rtl/chk/jlb_dp_chk.sv
rtl/chk/jlb_snet_host_chk.sv
rtl/chk/jlb_snet_node_chk.sv
rtl/chk/jlb_iso_chk.sv
rtl/chk/jlb_ep_buf_chk.sv
rtl/chk/jlb_ep_link_chk.sv
rtl/chk/jlb_ep_chk.sv
rtl/chk/jlb_ep_regs_chk.sv
rtl/chk/jlb_sched_chk.sv
rtl/chk/jlb_regs_chk.sv
rtl/chk/jlb_domain_chk.sv
rtl/chk/jlb_mbist_chk.sv
rtl/chk/jlb_bisr_chk.sv
dv/tb/top/jlb_tb_clock_gate.sv
dv/tb/top/jlb_tb_apb_driver.sv
dv/tb/top/jlb_tb_jtag.sv
dv/tb/top/jlb_tb_axi_mem.sv
dv/tb/top/jlb_tb_iso_responder.sv
dv/tb/top/jlb_tb_traffic.sv
dv/tb/top/jlb_tb_fault_collector.sv
dv/tb/top/jlb_tb_domain_monitor.sv
dv/tb/top/jlb_tb_plant_gates.sv
dv/tb/top/jlb_tb_plant_chains.sv
dv/tb/top/jlb_tb_mem_pkg.sv
dv/tb/top/jlb_tb_mem_collar.sv
dv/tb/top/jlb_tb_mem_domain.sv
dv/tb/top/jlb_tb_device.sv
dv/tb/top/tb_secrecy.sv
