rtl/common/dkd_ram_sp.v
rtl/common/dkd_ecc39_enc.v
rtl/common/dkd_ecc39_dec.v
rtl/lsu/dkd_dtcm_dma.v
rtl/lsu/dkd_dtcm.v
dv/assert/dkd_dtcm_chk.sv
dv/unit/dtcm/tb_dtcm.sv
