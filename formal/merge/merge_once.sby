# Two contexts behind a fetch model that holds each head until it is popped or
# flushed. prove: every carried op is a valid, not yet issued op of a live head
# on a slot of its kind, and a head pops exactly when its last op issues,
# unbounded. reach: a secondary op beside the primary, on the other ALU slot
# than its position as well, a split secondary packet that completes, a partly
# issued secondary packet dropped by each flush input and by the kill after an
# interrupt entry and then fetched again, and a move of the primary select,
# also to a context with a partly issued packet, within 12 cycles.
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
prove: read -formal dkd_arb.v dkd_scoreboard.v dkd_merge.v dkd_merge_once_prove.sv
reach: read -formal -DDKD_MERGE_COVER dkd_arb.v dkd_scoreboard.v dkd_merge.v dkd_merge_once_prove.sv
prep -top dkd_merge_once_prove

[files]
../../rtl/include/dkd_defs.vh
../../rtl/common/dkd_arb.v
../../rtl/issue/dkd_scoreboard.v
../../rtl/issue/dkd_merge.v
dkd_merge_once_prove.sv
