dv/bfm/dkd_bfm_pkg.sv
dv/bfm/dkd_axi_mem.sv
dv/bfm/dkd_axi_dma.sv
dv/bfm/dkd_apb_host.sv
dv/bfm/dkd_irq_src.sv
dv/assert/axi_master_chk.sv
dv/assert/axi_slave_chk.sv
dv/assert/apb_slave_chk.sv
dv/bfm/dkd_bfm_selftest.sv
dv/unit/bfm/tb_bfm.sv
