rtl/ctrl/dkd_mpu.v
dv/unit/mpu/tb_mpu.sv
