rtl/ctrl/dkd_sched_rq.v
rtl/ctrl/dkd_sched.v
dv/assert/dkd_sched_chk.sv
dv/unit/sched/tb_sched.sv
