rtl/common/dkd_fifo.v
rtl/bus/dkd_axi_master_rd.v
rtl/bus/dkd_axi_master_wr.v
rtl/bus/dkd_axi_master.v
dv/assert/dkd_fifo_chk.sv
dv/assert/dkd_axi_master_chk.sv
dv/unit/axi_master/tb_axi_master.sv
