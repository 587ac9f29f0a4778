rtl/common/dkd_arb.v
rtl/issue/dkd_scoreboard.v
rtl/issue/dkd_merge.v
