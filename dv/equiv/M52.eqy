# Request last flag of the beat sender outside a request. Within the
# scheduler and the top level the flag is only wired from the senders to the
# ring host, which takes the length from the command word instead.
# sources: rtl/common/jlb_pkg.sv rtl/sched/jlb_sched_pkg.sv rtl/sched/jlb_sched_beat_tx.sv
# sources: rtl/snet/jlb_snet_pkg.sv rtl/snet/jlb_crc16.sv rtl/snet/jlb_snet_host_window.sv
# sources: rtl/snet/jlb_snet_host_tx.sv rtl/snet/jlb_snet_host_rx.sv rtl/snet/jlb_snet_host.sv
# sources: dv/equiv/jlb_equiv_beat_host.sv

# Buffers between the names of one net would give every alias a partition of
# its own, which takes the run past its time budget
[options]
insbuf off

[gold]
plugin -i slang
read_slang --top jlb_equiv_beat_host {gold}
prep -top jlb_equiv_beat_host
zinit -all

[gate]
plugin -i slang
read_slang --top jlb_equiv_beat_host {gate}
prep -top jlb_equiv_beat_host
zinit -all

[strategy sat]
use sat
depth 4
