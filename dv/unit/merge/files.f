rtl/common/dkd_arb.v
rtl/issue/dkd_scoreboard.v
rtl/issue/dkd_merge.v
dv/assert/dkd_arb_chk.sv
dv/assert/dkd_scoreboard_chk.sv
dv/assert/dkd_merge_chk.sv
dv/unit/merge/tb_merge.sv
