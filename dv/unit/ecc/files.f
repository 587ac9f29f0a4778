rtl/common/dkd_ecc39_enc.v
rtl/common/dkd_ecc39_dec.v
rtl/common/dkd_ecc74_enc.v
rtl/common/dkd_ecc74_dec.v
dv/assert/dkd_ecc_chk.sv
dv/unit/ecc/tb_ecc.sv
