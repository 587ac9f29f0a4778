rtl/bus/dkd_axi_master_rd.v
rtl/bus/dkd_axi_master_wr.v
rtl/bus/dkd_axi_master.v
rtl/bus/dkd_axi_slave.v
rtl/bus/dkd_counters.v
rtl/bus/dkd_ecc_regs.v
rtl/bus/dkd_apb_regs.v
rtl/ctrl/dkd_intc.v
rtl/ctrl/dkd_debug.v
