# Two copies of the unit on two contexts, whose primary inputs are shared and
# whose secondary inputs are free in each copy. prove: the primary's slots,
# ops, pops and stall are the same in both copies, unbounded. reach: in copy 0,
# a secondary op beside the primary that copy 1 does not issue, on the other
# ALU slot than its position as well, a split secondary packet that completes,
# a partly issued secondary packet dropped by each flush input and by the kill
# after an interrupt entry and then fetched again, and the primary select
# turning valid over a partly issued packet and invalid, within 12 cycles.
[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
reach: smtbmc boolector

[script]
prove: read -formal dkd_arb.v dkd_scoreboard.v dkd_merge.v dkd_merge_iso_prove.sv
reach: read -formal -DDKD_MERGE_COVER dkd_arb.v dkd_scoreboard.v dkd_merge.v dkd_merge_iso_prove.sv
prep -top dkd_merge_iso_prove

[files]
../../rtl/include/dkd_defs.vh
../../rtl/common/dkd_arb.v
../../rtl/issue/dkd_scoreboard.v
../../rtl/issue/dkd_merge.v
dkd_merge_iso_prove.sv
