rtl/common/jlb_pkg.sv
rtl/common/jlb_tables_pkg.sv
rtl/common/jlb_sync2.sv
rtl/common/jlb_rst_sync.sv
rtl/common/jlb_rst_sample.sv
rtl/common/jlb_cdc_hs.sv
rtl/common/jlb_fifo.sv
rtl/snet/jlb_snet_pkg.sv
rtl/snet/jlb_crc16.sv
rtl/snet/jlb_snet_host_window.sv
rtl/snet/jlb_snet_host_tx.sv
rtl/snet/jlb_snet_host_rx.sv
rtl/snet/jlb_snet_host.sv
rtl/snet/jlb_snet_node.sv
rtl/iso/jlb_iso.sv
rtl/dp/jlb_prpg.sv
rtl/dp/jlb_seq.sv
rtl/dp/jlb_mask.sv
rtl/dp/jlb_cmp_compactor.sv
rtl/dp/jlb_cmp_misr.sv
rtl/dp/jlb_cmp_fail_fifo.sv
rtl/dp/jlb_cmp_chain.sv
rtl/dp/jlb_cmp.sv
rtl/dp/jlb_dp.sv
rtl/mbist/jlb_mbist_fail_fifo.sv
rtl/mbist/jlb_mbist_log.sv
rtl/mbist/jlb_mbist.sv
rtl/mbist/jlb_bisr.sv
rtl/ep/jlb_ep_buf.sv
rtl/ep/jlb_ep_link.sv
rtl/ep/jlb_ep_regs.sv
rtl/ep/jlb_ep_session.sv
rtl/ep/jlb_ep.sv
rtl/top/jlb_domain.sv
rtl/sched/jlb_sched_pkg.sv
rtl/sched/jlb_sched_fetch.sv
rtl/sched/jlb_sched_admit.sv
rtl/sched/jlb_sched_ctx_fetch.sv
rtl/sched/jlb_sched_pair.sv
rtl/sched/jlb_sched_ctx_pkt.sv
rtl/sched/jlb_sched_beat_tx.sv
rtl/sched/jlb_sched_drain.sv
rtl/sched/jlb_sched_ctx.sv
rtl/sched/jlb_sched_group.sv
rtl/sched/jlb_sched_prog.sv
rtl/sched/jlb_sched.sv
rtl/sched/jlb_regs_faillog.sv
rtl/sched/jlb_regs_chainlog.sv
rtl/sched/jlb_regs.sv
rtl/auth/jlb_auth_pkg.sv
rtl/auth/jlb_present80.sv
rtl/auth/jlb_auth_tap.sv
rtl/auth/jlb_auth_engine.sv
rtl/auth/jlb_auth.sv
rtl/top/jlb_top.sv
