rtl/common/dkd_ram_sp.v
rtl/common/dkd_ecc74_enc.v
rtl/common/dkd_ecc74_dec.v
rtl/fetch/dkd_decode.v
rtl/fetch/dkd_pktdec.v
rtl/fetch/dkd_bpred.v
rtl/fetch/dkd_ras.v
rtl/fetch/dkd_pktbuf.v
rtl/fetch/dkd_itcm.v
rtl/fetch/dkd_icache.v
rtl/fetch/dkd_fetch_port.v
rtl/fetch/dkd_fetch.v
dv/assert/dkd_pktbuf_chk.sv
dv/assert/dkd_itcm_chk.sv
dv/assert/dkd_fetch_chk.sv
dv/assert/dkd_icache_chk.sv
dv/unit/fetch/tb_fetch.sv
