rtl/common/dkd_ram_sp.v
rtl/common/dkd_fifo.v
