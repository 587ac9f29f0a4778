[options]
mode prove

[engines]
abc pdr

[script]
read -formal dkd_arb.v dkd_scoreboard.v dkd_merge.v dkd_merge_once_prove.sv
prep -top dkd_merge_once_prove

[files]
../../rtl/include/dkd_defs.vh
../../rtl/common/dkd_arb.v
../../rtl/issue/dkd_scoreboard.v
../../rtl/issue/dkd_merge.v
dkd_merge_once_prove.sv
