# The ready queue at four entries. prove: the head is the highest priority and
# the oldest among equals, and pushes and pops add and remove exactly one
# entry each, unbounded. reach: a full queue, and a head that is not in entry
# 0 of a full queue, within 16 cycles.
[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 16

[engines]
prove: abc pdr
reach: smtbmc boolector

[script]
prove: read -formal dkd_sched_small.vh dkd_sched_rq.v dkd_sched_rq_prove.sv
reach: read -formal -DDKD_RQ_COVER dkd_sched_small.vh dkd_sched_rq.v dkd_sched_rq_prove.sv
prep -top dkd_sched_rq_prove

[files]
../../rtl/include/dkd_defs.vh
../../rtl/ctrl/dkd_sched_rq.v
dkd_sched_small.vh
dkd_sched_rq_prove.sv
