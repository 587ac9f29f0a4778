rtl/exec/dkd_div.v
dv/assert/dkd_div_chk.sv
dv/unit/div/tb_div.sv
