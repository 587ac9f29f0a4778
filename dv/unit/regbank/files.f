rtl/regs/dkd_regbank.v
dv/assert/dkd_regbank_chk.sv
dv/unit/regbank/tb_regbank.sv
