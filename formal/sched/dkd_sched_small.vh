`include "dkd_defs.vh"
`undef DKD_RQ_DEPTH
`undef DKD_RQ_CNT_W
`define DKD_RQ_DEPTH 4
`define DKD_RQ_CNT_W 3
`undef DKD_TID_W
`undef DKD_TID_BOOT
`define DKD_TID_W 5
`define DKD_TID_BOOT 5'd1
`undef DKD_NCTX
`undef DKD_CTX_W
`define DKD_NCTX 2
`define DKD_CTX_W 1
