rtl/lsu/dkd_lsu_align.v
rtl/lsu/dkd_stbuf.v
rtl/lsu/dkd_dtcm_dma.v
rtl/lsu/dkd_dtcm.v
rtl/lsu/dkd_lsu_wait.v
rtl/lsu/dkd_lsu_io.v
rtl/lsu/dkd_mshr.v
rtl/lsu/dkd_dcache_c1.v
rtl/lsu/dkd_dcache_c2.v
rtl/lsu/dkd_dcache_err.v
rtl/lsu/dkd_dcache.v
rtl/lsu/dkd_lsu_ex.v
rtl/lsu/dkd_lsu_resv.v
rtl/lsu/dkd_lsu.v
