# Loop bound one past the last word of the chain vector. The extra pass
# writes word 16 of 16-word vectors, which does not exist, so nothing changes.
# sources: rtl/common/jlb_pkg.sv rtl/sched/jlb_sched_pkg.sv rtl/sched/jlb_sched_ctx_fetch.sv

[gold]
plugin -i slang
read_slang --top jlb_sched_ctx_fetch {gold}
prep -top jlb_sched_ctx_fetch
zinit -all

[gate]
plugin -i slang
read_slang --top jlb_sched_ctx_fetch {gate}
prep -top jlb_sched_ctx_fetch
zinit -all

[strategy sat]
use sat
depth 4
