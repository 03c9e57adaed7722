[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top jlb_req_len_ctx_formal -DFORMAL jlb_pkg.sv jlb_sched_pkg.sv jlb_fifo.sv jlb_sched_ctx_fetch.sv jlb_sched_pair.sv jlb_sched_ctx_pkt.sv jlb_sched_beat_tx.sv jlb_sched_drain.sv jlb_sched_ctx.sv jlb_req_len_mon.sv jlb_req_len_ctx_formal.sv
prep -top jlb_req_len_ctx_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/sched/jlb_sched_pkg.sv
../../../rtl/common/jlb_fifo.sv
../../../rtl/sched/jlb_sched_ctx_fetch.sv
../../../rtl/sched/jlb_sched_pair.sv
../../../rtl/sched/jlb_sched_ctx_pkt.sv
../../../rtl/sched/jlb_sched_beat_tx.sv
../../../rtl/sched/jlb_sched_drain.sv
../../../rtl/sched/jlb_sched_ctx.sv
jlb_req_len_mon.sv
jlb_req_len_ctx_formal.sv
