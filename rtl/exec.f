rtl/exec/dkd_alu.v
rtl/exec/dkd_mac.v
rtl/exec/dkd_div.v
rtl/exec/dkd_bru.v
rtl/ctrl/dkd_csr.v
rtl/ctrl/dkd_sched_rq.v
rtl/ctrl/dkd_sched.v
