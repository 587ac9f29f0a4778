# single: four requesters and one grant, the slot 2 and slot 3 arbiters of the
# four-context merge. dual: four requesters and two grants, the alu arbiter of the
# two-context merge. The boost is a free input in every task. The bound counts every
# free cycle that a requester loses, to boosted requesters as well. The reach tasks
# cover a wait of 16, where a requester starves and outranks the others. The order
# tasks prove that a requester without boost passes a boosted one only once it has
# starved, and that boosted requesters pass each other only by age.
[tasks]
single
dual
reach_single
reach_dual
order_single
order_dual

[options]
single: mode prove
dual: mode prove
reach_single: mode cover
reach_single: depth 24
reach_dual: mode cover
reach_dual: depth 24
order_single: mode prove
order_dual: mode prove

[engines]
single: abc pdr
dual: abc pdr
reach_single: smtbmc boolector
reach_dual: smtbmc boolector
order_single: abc pdr
order_dual: abc pdr

[script]
reach_single: read -formal -DDKD_ARB_COVER dkd_arb.v dkd_arb_prove.sv
reach_dual: read -formal -DDKD_ARB_COVER dkd_arb.v dkd_arb_prove.sv
order_single: read -formal -DDKD_ARB_ORDER dkd_arb.v dkd_arb_prove.sv
order_dual: read -formal -DDKD_ARB_ORDER dkd_arb.v dkd_arb_prove.sv
single: read -formal dkd_arb.v dkd_arb_prove.sv
dual: read -formal dkd_arb.v dkd_arb_prove.sv
single: chparam -set NREQ 4 -set NGNT 1 dkd_arb_prove
order_single: chparam -set NREQ 4 -set NGNT 1 dkd_arb_prove
reach_single: chparam -set NREQ 4 -set NGNT 1 dkd_arb_prove
dual: chparam -set NREQ 4 -set NGNT 2 dkd_arb_prove
order_dual: chparam -set NREQ 4 -set NGNT 2 dkd_arb_prove
reach_dual: chparam -set NREQ 4 -set NGNT 2 dkd_arb_prove
prep -top dkd_arb_prove

[files]
../../rtl/common/dkd_arb.v
dkd_arb_prove.sv
