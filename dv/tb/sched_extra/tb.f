+incdir+dv/tb/sched_extra
-f rtl/sched/sched.f
-f rtl/chk/sched_chk.f
dv/tb/sched_extra/tb_regs.sv
dv/tb/sched_extra/tb_sched.sv
dv/tb/sched_extra/tb_sched_scan_en.sv
dv/tb/sched_extra/tb_sched_group.sv
