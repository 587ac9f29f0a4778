rtl/common/dkd_fifo.v
rtl/bus/dkd_axi_slave.v
dv/assert/dkd_fifo_chk.sv
dv/assert/dkd_axi_slave_chk.sv
dv/unit/axi_slave/tb_axi_slave.sv
