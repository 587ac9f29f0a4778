# The scheduler with two contexts, a ready queue of four entries and five-bit
# identifiers. bmc: identifiers are distinct over contexts and queued threads,
# a create makes exactly one thread that stays held until its exit, and a
# joiner sleeps on a held target and is answered exactly once, by its target's
# exit. reach: a joiner answered by an exit that starts a queued thread, and a
# create refused by a full queue, within 16 cycles.
[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 10
reach: mode cover
reach: depth 16

[engines]
bmc: abc bmc3
reach: smtbmc boolector

[script]
bmc: read -formal dkd_sched_small.vh dkd_sched_rq.v dkd_sched.v dkd_sched_prove.sv
reach: read -formal -DDKD_SCHED_COVER dkd_sched_small.vh dkd_sched_rq.v dkd_sched.v dkd_sched_prove.sv
hierarchy -top dkd_sched_prove
proc
flatten
connect -nounset -set rq_valid u_sched.rq_valid
connect -nounset -set rq_tid u_sched.rq_tid
prep -top dkd_sched_prove
bmc: memory_map -formal
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq

[files]
../../rtl/include/dkd_defs.vh
../../rtl/ctrl/dkd_sched_rq.v
../../rtl/ctrl/dkd_sched.v
dkd_sched_small.vh
dkd_sched_prove.sv
