rtl/ctrl/dkd_mpu.v
dv/assert/dkd_mpu_chk.sv
dv/unit/mpu/tb_mpu.sv
