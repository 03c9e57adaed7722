-f rtl/top/domain.f
rtl/snet/jlb_snet_pkg.sv
rtl/snet/jlb_crc16.sv
rtl/snet/jlb_snet_host_window.sv
rtl/snet/jlb_snet_host_tx.sv
rtl/snet/jlb_snet_host_rx.sv
rtl/snet/jlb_snet_host.sv
dv/tb/cluster/tb_cluster_plant.sv
dv/tb/cluster/tb_cluster_responder.sv
dv/tb/cluster/tb_cluster_memory.sv
dv/tb/cluster/tb_cluster_chain.sv
dv/tb/cluster/tb_cluster_scan_monitor.sv
dv/tb/cluster/tb_cluster.sv
