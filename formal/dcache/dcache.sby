# The D-cache with its MSHRs and eviction buffer on two sets and eight tags,
# whole-cache walks left out. bmc: at most one MSHR per line and per set, at
# most one write-back of a line in the eviction buffer, and every refill beat
# written to the way and set its MSHR reserved, with the tag and valid bit of
# that way on the last beat, to depth 16. reach: a refill that ends without
# error within 10 cycles, as an assertion expected to fail.
[tasks]
bmc
reach

[options]
bmc: mode bmc
bmc: depth 16
reach: mode bmc
reach: depth 10
reach: expect fail
reach: aigsmt none

[engines]
abc bmc3

[script]
bmc: read -formal dkd_ram_sp.v dkd_mshr.v dkd_dcache_c1.v dkd_dcache_c2.v dkd_dcache_err.v dkd_dcache.v dkd_dcache_prove.sv
reach: read -formal -DDKD_DCACHE_REACH dkd_ram_sp.v dkd_mshr.v dkd_dcache_c1.v dkd_dcache_c2.v dkd_dcache_err.v dkd_dcache.v dkd_dcache_prove.sv
hierarchy -top dkd_dcache_prove
proc
flatten
connect -nounset -set ms_state u_dcache.u_mshr.ms_state_reg
connect -nounset -set ms_line u_dcache.u_mshr.ms_line_reg
connect -nounset -set eb_state u_dcache.u_mshr.eb_state_reg
connect -nounset -set eb_line u_dcache.u_mshr.eb_line_reg
connect -nounset -set alloc_valid u_dcache.alloc_valid
connect -nounset -set alloc_id u_dcache.alloc_id
connect -nounset -set alloc_way u_dcache.alloc_way
connect -nounset -set alloc_line u_dcache.c2_line
connect -nounset -set data_we u_dcache.u_c1.data_we
connect -nounset -set data_addr u_dcache.u_c1.data_addr
connect -nounset -set tag_we u_dcache.u_c1.tag_we
connect -nounset -set tag_wdata u_dcache.u_c1.tag_wdata
connect -nounset -set valid_bits u_dcache.valid_reg
prep -top dkd_dcache_prove
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/include/dkd_defs.vh
../../rtl/lsu/dkd_mshr.v
../../rtl/lsu/dkd_dcache_c1.v
../../rtl/lsu/dkd_dcache_c2.v
../../rtl/lsu/dkd_dcache_err.v
../../rtl/lsu/dkd_dcache.v
dkd_ram_sp.v
dkd_dcache_prove.sv
