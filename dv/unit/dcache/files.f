dv/bfm/dkd_bfm_pkg.sv
rtl/lsu/dkd_mshr.v
rtl/lsu/dkd_dcache_c1.v
rtl/lsu/dkd_dcache_c2.v
rtl/lsu/dkd_dcache_err.v
rtl/lsu/dkd_dcache.v
rtl/common/dkd_ram_sp.v
rtl/common/dkd_fifo.v
dv/assert/dkd_dcache_chk.sv
dv/unit/dcache/tb_dcache.sv
