rtl/ctrl/dkd_intc.v
dv/assert/dkd_intc_chk.sv
dv/unit/intc/tb_intc.sv
