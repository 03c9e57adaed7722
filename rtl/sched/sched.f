rtl/common/jlb_pkg.sv
rtl/common/jlb_fifo.sv
rtl/common/jlb_sync2.sv
rtl/common/jlb_rst_sample.sv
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
