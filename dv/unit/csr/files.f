rtl/ctrl/dkd_mpu.v
rtl/ctrl/dkd_csr.v
dv/assert/dkd_csr_chk.sv
dv/unit/csr/tb_csr.sv
