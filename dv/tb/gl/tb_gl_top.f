+define+JLB_GATE_LEVEL
-f dv/tb/gl/tb_gl.f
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
dv/tb/top/jlb_tb_inrun_monitor.sv
dv/tb/top/jlb_tb_mem_pkg.sv
dv/tb/top/jlb_tb_mem_collar.sv
dv/tb/top/jlb_tb_mem_domain.sv
dv/tb/top/jlb_tb_device.sv
dv/tb/top/tb_top.sv
