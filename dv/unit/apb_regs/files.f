rtl/bus/dkd_counters.v
rtl/bus/dkd_ecc_regs.v
rtl/ctrl/dkd_intc.v
rtl/ctrl/dkd_debug.v
rtl/bus/dkd_apb_regs.v
dv/assert/dkd_counters_chk.sv
dv/assert/dkd_ecc_regs_chk.sv
dv/assert/dkd_intc_chk.sv
dv/assert/dkd_debug_chk.sv
dv/assert/dkd_apb_regs_chk.sv
dv/unit/apb_regs/tb_apb_regs.sv
