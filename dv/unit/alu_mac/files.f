rtl/exec/dkd_alu.v
rtl/exec/dkd_mac.v
rtl/exec/dkd_bru.v
dv/unit/alu_mac/tb_alu_mac.sv
