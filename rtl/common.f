rtl/common/dkd_ram_sp.v
rtl/common/dkd_fifo.v
rtl/common/dkd_ecc39_enc.v
rtl/common/dkd_ecc39_dec.v
rtl/common/dkd_ecc74_enc.v
rtl/common/dkd_ecc74_dec.v
