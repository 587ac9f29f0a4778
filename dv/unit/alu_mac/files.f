rtl/exec/dkd_alu.v
rtl/exec/dkd_mac.v
dv/unit/alu_mac/tb_alu_mac.sv
