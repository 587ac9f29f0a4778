# The AXI master. bmc: read ids go out once per request and a line id only
# while no burst of it is outstanding, line beats, device data and write
# responses go back to the requester that owns their id, and a primary device
# read waits on AR for at most one other read and for no secondary read
# accepted after it. reach: the allowed wait, answers behind others of the
# same id, and interleaved line beats, within 12 cycles.
[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 12
reach: mode cover
reach: depth 12

[engines]
bmc: abc bmc3
reach: smtbmc boolector

[script]
bmc: read -formal dkd_fifo.v dkd_axi_master_rd.v dkd_axi_master_wr.v dkd_axi_master.v dkd_axi_master_prove.sv
reach: read -formal -DDKD_AXI_COVER dkd_fifo.v dkd_axi_master_rd.v dkd_axi_master_wr.v dkd_axi_master.v dkd_axi_master_prove.sv
prep -top dkd_axi_master_prove
bmc: memory_map -formal
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq

[files]
../../rtl/include/dkd_defs.vh
../../rtl/common/dkd_fifo.v
../../rtl/bus/dkd_axi_master_rd.v
../../rtl/bus/dkd_axi_master_wr.v
../../rtl/bus/dkd_axi_master.v
dkd_axi_master_prove.sv
