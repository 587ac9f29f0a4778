rtl/fetch/dkd_decode.v
rtl/fetch/dkd_pktdec.v
dv/unit/decode/tb_decode.sv
