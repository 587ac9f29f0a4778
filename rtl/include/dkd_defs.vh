`ifndef DKD_DEFS_VH
`define DKD_DEFS_VH

// contexts and packets
`define DKD_NCTX 4
`define DKD_CTX_W 2
`define DKD_NSLOT 4
`define DKD_XLEN 32
`define DKD_PKT_W 128
`define DKD_PKT_BYTES 16
`define DKD_ACC_W 40
`define DKD_NACC 4
`define DKD_TID_W 8
`define DKD_PRIO_W 4
`define DKD_SEQ_W 4
`define DKD_PRED_W 16
`define DKD_NOP 32'h0000_0013

// slot kinds
`define DKD_KIND_W 2
`define DKD_KIND_ALU 2'd0
`define DKD_KIND_MAC 2'd1
`define DKD_KIND_LS 2'd2

// memory map
`define DKD_ITCM_BASE 32'h0000_0000
`define DKD_ITCM_AW 16
`define DKD_DTCM_BASE 32'h0002_0000
`define DKD_DTCM_AW 17
`define DKD_SYS_BASE 32'h0004_0000
`define DKD_SYS_AW 16
`define DKD_DEV_BASE 32'h4000_0000
`define DKD_DEV_AW 30
`define DKD_CACHE_BASE 32'h8000_0000
`define DKD_CACHE_AW 31

// d-cache geometry and request kinds
`define DKD_DC_WAYS 4
`define DKD_DC_WAY_W 2
`define DKD_DC_SET_W 7
`define DKD_DC_TAG_W 18
`define DKD_DC_LINE_W 26
`define DKD_DC_MSHRS 4
`define DKD_DC_MSHR_W 2
`define DKD_DC_EBS 4
`define DKD_DC_EB_W 2
`define DKD_DC_RQ_W 3
`define DKD_DC_RQ_LOAD 3'd0
`define DKD_DC_RQ_SC 3'd1
`define DKD_DC_RQ_CLEAN 3'd2
`define DKD_DC_RQ_INVAL 3'd3
`define DKD_DC_RQ_FLUSH 3'd4
`define DKD_DC_RQ_CLEANALL 3'd5
`define DKD_DC_RQ_INVALALL 3'd6
`define DKD_DC_RQ_FLUSHALL 3'd7

// major opcodes
`define DKD_OPC_LOAD 7'b0000011
`define DKD_OPC_CUSTOM0 7'b0001011
`define DKD_OPC_MISC_MEM 7'b0001111
`define DKD_OPC_OP_IMM 7'b0010011
`define DKD_OPC_AUIPC 7'b0010111
`define DKD_OPC_STORE 7'b0100011
`define DKD_OPC_CUSTOM1 7'b0101011
`define DKD_OPC_AMO 7'b0101111
`define DKD_OPC_OP 7'b0110011
`define DKD_OPC_LUI 7'b0110111
`define DKD_OPC_CUSTOM2 7'b1011011
`define DKD_OPC_BRANCH 7'b1100011
`define DKD_OPC_JALR 7'b1100111
`define DKD_OPC_JAL 7'b1101111
`define DKD_OPC_SYSTEM 7'b1110011
`define DKD_OPC_CUSTOM3 7'b1111011

// custom-0 funct3, alu slot register forms
`define DKD_F3_SADD 3'b000
`define DKD_F3_SSUB 3'b001
`define DKD_F3_SADDH 3'b010
`define DKD_F3_SSUBH 3'b011
`define DKD_F3_SRAR 3'b100
`define DKD_F3_SLLS 3'b101
`define DKD_F3_SAT16 3'b110
`define DKD_F3_ABSS 3'b111

// custom-1 funct3, alu slot immediate forms
`define DKD_F3_SRARI 3'b100
`define DKD_F3_SLLSI 3'b101

// custom-2 funct3, mac slot
`define DKD_F3_DMAC 3'b000
`define DKD_F3_DMUL 3'b001
`define DKD_F3_ACCCLR 3'b010
`define DKD_F3_ACCW 3'b011
`define DKD_F3_ACCWH 3'b100
`define DKD_F3_ACCR 3'b101
`define DKD_F3_ACCRH 3'b110
`define DKD_F3_ACCEXT 3'b111

// custom-2 funct7 fields
`define DKD_F7_ACC 1:0
`define DKD_F7_SUB 2
`define DKD_F7_UNS 3

// custom-3 funct3, ls/branch slot
`define DKD_F3_TCREATE 3'b000
`define DKD_F3_TJOIN 3'b001
`define DKD_F3_TEXIT 3'b010
`define DKD_F3_CMO 3'b011

// custom-3 cmo funct7
`define DKD_F7_DCLEAN 7'd0
`define DKD_F7_DINVAL 7'd1
`define DKD_F7_DFLUSH 7'd2
`define DKD_F7_DCLEANALL 7'd4
`define DKD_F7_DINVALALL 7'd5
`define DKD_F7_DFLUSHALL 7'd6
`define DKD_F7_IINVALALL 7'd8
`define DKD_CMO_ALL_FIRST 5'd4

// functional units
`define DKD_FU_W 4
`define DKD_FU_ALU 4'd0
`define DKD_FU_MUL 4'd1
`define DKD_FU_DIV 4'd2
`define DKD_FU_MAC 4'd3
`define DKD_FU_LSU 4'd4
`define DKD_FU_BRU 4'd5
`define DKD_FU_CSR 4'd6
`define DKD_FU_SYS 4'd7
`define DKD_FU_THR 4'd8
`define DKD_FU_CMO 4'd9

// alu operations
`define DKD_OP_W 5
`define DKD_ALU_ADD 5'd0
`define DKD_ALU_SUB 5'd1
`define DKD_ALU_SLL 5'd2
`define DKD_ALU_SLT 5'd3
`define DKD_ALU_SLTU 5'd4
`define DKD_ALU_XOR 5'd5
`define DKD_ALU_SRL 5'd6
`define DKD_ALU_SRA 5'd7
`define DKD_ALU_OR 5'd8
`define DKD_ALU_AND 5'd9
`define DKD_ALU_PASSB 5'd10
`define DKD_ALU_SADD 5'd11
`define DKD_ALU_SSUB 5'd12
`define DKD_ALU_SADDH 5'd13
`define DKD_ALU_SSUBH 5'd14
`define DKD_ALU_SRAR 5'd15
`define DKD_ALU_SLLS 5'd16
`define DKD_ALU_SAT16 5'd17
`define DKD_ALU_ABSS 5'd18

// multiply and divide operations
`define DKD_MUL_MUL 5'd0
`define DKD_MUL_MULH 5'd1
`define DKD_MUL_MULHSU 5'd2
`define DKD_MUL_MULHU 5'd3
`define DKD_DIV_DIV 5'd0
`define DKD_DIV_DIVU 5'd1
`define DKD_DIV_REM 5'd2
`define DKD_DIV_REMU 5'd3

// mac operations, bit 3 sub and bit 4 unsigned for dmac and dmul
`define DKD_MAC_DMAC 5'd0
`define DKD_MAC_DMUL 5'd1
`define DKD_MAC_ACCCLR 5'd2
`define DKD_MAC_ACCW 5'd3
`define DKD_MAC_ACCWH 5'd4
`define DKD_MAC_ACCR 5'd5
`define DKD_MAC_ACCRH 5'd6
`define DKD_MAC_ACCEXT 5'd7
`define DKD_MAC_OPSUB 3
`define DKD_MAC_OPUNS 4
`define DKD_MAC_OPHALF 3

// load/store operations
`define DKD_LSU_LB 5'd0
`define DKD_LSU_LH 5'd1
`define DKD_LSU_LW 5'd2
`define DKD_LSU_LBU 5'd4
`define DKD_LSU_LHU 5'd5
`define DKD_LSU_SB 5'd8
`define DKD_LSU_SH 5'd9
`define DKD_LSU_SW 5'd10
`define DKD_LSU_LR 5'd16
`define DKD_LSU_SC 5'd17
`define DKD_LSU_FENCE 5'd18

// branch operations
`define DKD_BRU_BEQ 5'd0
`define DKD_BRU_BNE 5'd1
`define DKD_BRU_BLT 5'd4
`define DKD_BRU_BGE 5'd5
`define DKD_BRU_BLTU 5'd6
`define DKD_BRU_BGEU 5'd7
`define DKD_BRU_JAL 5'd8
`define DKD_BRU_JALR 5'd9

// csr operations, bit 2 selects the immediate source
`define DKD_CSR_RW 5'd1
`define DKD_CSR_RS 5'd2
`define DKD_CSR_RC 5'd3
`define DKD_CSR_RWI 5'd5
`define DKD_CSR_RSI 5'd6
`define DKD_CSR_RCI 5'd7

// system operations
`define DKD_SYS_ECALL 5'd0
`define DKD_SYS_EBREAK 5'd1
`define DKD_SYS_MRET 5'd2
`define DKD_SYS_WFI 5'd3
`define DKD_SYS_FENCEI 5'd4

// thread operations
`define DKD_THR_CREATE 5'd0
`define DKD_THR_JOIN 5'd1
`define DKD_THR_EXIT 5'd2

// cache maintenance operations
`define DKD_CMO_DCLEAN 5'd0
`define DKD_CMO_DINVAL 5'd1
`define DKD_CMO_DFLUSH 5'd2
`define DKD_CMO_DCLEANALL 5'd4
`define DKD_CMO_DINVALALL 5'd5
`define DKD_CMO_DFLUSHALL 5'd6
`define DKD_CMO_IINVALALL 5'd8

// decoded operation, one per packet position
`define DKD_UOP_V 0
`define DKD_UOP_ILL 1
`define DKD_UOP_FU 5:2
`define DKD_UOP_OP 10:6
`define DKD_UOP_RD 15:11
`define DKD_UOP_RD_WE 16
`define DKD_UOP_RS1 21:17
`define DKD_UOP_RS1_RE 22
`define DKD_UOP_RS2 27:23
`define DKD_UOP_RS2_RE 28
`define DKD_UOP_IMM 60:29
`define DKD_UOP_IMM_SEL 61
`define DKD_UOP_PC_SEL 62
`define DKD_UOP_ACC 64:63
`define DKD_UOP_ACC_RE 65
`define DKD_UOP_ACC_WE 66
`define DKD_UOP_SERIAL 67
`define DKD_UOP_W 68

// trap causes
`define DKD_CAUSE_W 32
`define DKD_EXC_INSN_MISALIGN 32'd0
`define DKD_EXC_INSN_FAULT 32'd1
`define DKD_EXC_ILLEGAL 32'd2
`define DKD_EXC_BREAK 32'd3
`define DKD_EXC_LOAD_MISALIGN 32'd4
`define DKD_EXC_LOAD_FAULT 32'd5
`define DKD_EXC_STORE_MISALIGN 32'd6
`define DKD_EXC_STORE_FAULT 32'd7
`define DKD_EXC_ECALL_U 32'd8
`define DKD_EXC_ECALL_M 32'd11
// watchpoint hit, turned into a debug halt at wb and never written to mcause
`define DKD_EXC_DBG_WATCH 32'd24
`define DKD_IRQ_FLAG 32'h8000_0000
`define DKD_IRQ_SRC_BASE 16
`define DKD_IRQ_CODE_SCHED 80
`define DKD_IRQ_CODE_BUSERR 81
`define DKD_VEC_SHIFT 6

// csr numbers
`define DKD_CSR_MSTATUS 12'h300
`define DKD_CSR_MISA 12'h301
`define DKD_CSR_MIE 12'h304
`define DKD_CSR_MTVEC 12'h305
`define DKD_CSR_MSCRATCH 12'h340
`define DKD_CSR_MEPC 12'h341
`define DKD_CSR_MCAUSE 12'h342
`define DKD_CSR_MTVAL 12'h343
`define DKD_CSR_MIP 12'h344
`define DKD_CSR_MCYCLE 12'hB00
`define DKD_CSR_MINSTRET 12'hB02
`define DKD_CSR_MCYCLEH 12'hB80
`define DKD_CSR_MINSTRETH 12'hB82
`define DKD_CSR_CYCLE 12'hC00
`define DKD_CSR_INSTRET 12'hC02
`define DKD_CSR_CYCLEH 12'hC80
`define DKD_CSR_INSTRETH 12'hC82
`define DKD_CSR_MHARTID 12'hF14
`define DKD_CSR_PRIO 12'h7C0
`define DKD_CSR_PRIMARY 12'h7C1
`define DKD_CSR_LEVEL 12'h7C2
`define DKD_CSR_TID 12'hFC0
`define DKD_CSR_MPUADDR0 12'h7D0
`define DKD_CSR_MPUCFG0 12'h7E0

// csr fields
`define DKD_MSTATUS_MIE 3
`define DKD_MSTATUS_MPIE 7
`define DKD_MSTATUS_MPP 12:11
`define DKD_MIE_MEIE 11
`define DKD_MIE_SCHED 16
`define DKD_MIE_BUSERR 17
`define DKD_MISA_VALUE 32'h4000_1100
`define DKD_PRIV_U 2'b00
`define DKD_PRIV_M 2'b11

// thread scheduler
`define DKD_RQ_DEPTH 16
`define DKD_RQ_IDX_W 4
`define DKD_RQ_CNT_W 5
`define DKD_TID_BOOT 8'd1

// mpu regions, base and limit in 32-byte granules
`define DKD_MPU_NREG 16
`define DKD_MPU_IDX_W 4
`define DKD_MPU_GRAN 5
`define DKD_MPU_GRAN_W 27
`define DKD_MPU_ADDR 31:5
`define DKD_MPU_LIMIT 31:5
`define DKD_MPU_R 0
`define DKD_MPU_W 1
`define DKD_MPU_X 2
`define DKD_MPU_EN 3
`define DKD_MPU_L 4

// context states
`define DKD_CST_W 3
`define DKD_CST_FREE 3'd0
`define DKD_CST_RUN 3'd1
`define DKD_CST_JOIN 3'd2
`define DKD_CST_WFI 3'd3
`define DKD_CST_HALT 3'd4

// system register offsets
`define DKD_SR_ID 16'h0000
`define DKD_SR_PRIMARY 16'h0004
`define DKD_SR_BUSERR 16'h0008
`define DKD_SR_BUSERR_ADDR 16'h000C
`define DKD_SR_CTX_STATE 16'h0010
`define DKD_SR_RQ_COUNT 16'h0014
`define DKD_SR_CTX_TID 16'h0018
`define DKD_SR_CNT_CTRL 16'h0100
`define DKD_SR_CNT_CYCLE_LO 16'h0108
`define DKD_SR_CNT_CYCLE_HI 16'h010C
`define DKD_SR_CNT_ISSUE0 16'h0110
`define DKD_SR_CNT_RETPKT0 16'h0120
`define DKD_SR_CNT_RETOP0 16'h0130
`define DKD_SR_CNT_PSTALL 16'h0140
`define DKD_SR_ECC_CTRL 16'h0200
`define DKD_SR_ECC_STATUS 16'h0204
`define DKD_SR_ECC_DTCM_ADDR 16'h0208
`define DKD_SR_ECC_ITCM_ADDR 16'h020C
`define DKD_SR_ECC_DTCM_COUNT 16'h0210
`define DKD_SR_ECC_ITCM_COUNT 16'h0214
`define DKD_SR_ECC_INJECT 16'h0218
`define DKD_SR_ECC_WALK 16'h021C
`define DKD_SR_INTC_CFG0 16'h1000
`define DKD_SR_INTC_PEND_LO 16'h1100
`define DKD_SR_INTC_PEND_HI 16'h1104
`define DKD_SR_INTC_THRESH0 16'h1110
`define DKD_SR_INTC_LEVEL_LO 16'h1120
`define DKD_SR_INTC_LEVEL_HI 16'h1124
`define DKD_SR_DBG_CTX0 16'h2000
`define DKD_SR_DBG_CTX_STRIDE 16'h0100
`define DKD_SR_DBG_CTRL 8'h00
`define DKD_SR_DBG_STATUS 8'h04
`define DKD_SR_DBG_PC 8'h08
`define DKD_SR_DBG_CAUSE 8'h0C
`define DKD_SR_DBG_SEL 8'h10
`define DKD_SR_DBG_DATA 8'h14
`define DKD_SR_DBG_CFG 8'h18
`define DKD_SR_DBG_BP0 16'h2400
`define DKD_SR_DBG_WP0 16'h2420
`define DKD_SR_DBG_TRIG_STRIDE 16'h0008
`define DKD_SR_DBG_MEM_ADDR 16'h2440
`define DKD_SR_DBG_MEM_DATA 16'h2444
`define DKD_SR_ID_VALUE 32'h444B_0100

// debug fields
`define DKD_DBG_NBP 4
`define DKD_DBG_NWP 2
`define DKD_DBG_CTRL_HALT 0
`define DKD_DBG_CTRL_RESUME 1
`define DKD_DBG_CTRL_STEP 2
`define DKD_DBG_CFG_EBREAK 0
`define DKD_DBG_CFG_STEPIE 1
`define DKD_DBG_CAUSE_REQ 0
`define DKD_DBG_CAUSE_BOOT 1
`define DKD_DBG_CAUSE_STEP 2
`define DKD_DBG_CAUSE_BP 3
`define DKD_DBG_CAUSE_WP 4
`define DKD_DBG_CAUSE_EBREAK 5
`define DKD_DBG_SEL_ACC 12'h020
`define DKD_DBG_SEL_CSR 16'h1000
`define DKD_DBG_TRIG_MASK 3:0
`define DKD_DBG_WP_LOAD 8
`define DKD_DBG_WP_STORE 9

// tcm error checking
`define DKD_ECC_D_CHECK_W 7
`define DKD_ECC_D_WORD_W 39
`define DKD_ECC_I_DATA_W 66
`define DKD_ECC_I_CHECK_W 8
`define DKD_ECC_I_WORD_W 74
`define DKD_ECC_CNT_W 16
`define DKD_ECC_CTRL_DTCM 0
`define DKD_ECC_CTRL_ITCM 1
`define DKD_ECC_ST_DCORR 0
`define DKD_ECC_ST_DUNCORR 1
`define DKD_ECC_ST_ICORR 2
`define DKD_ECC_ST_IUNCORR 3
`define DKD_ECC_INJ_DTCM 0
`define DKD_ECC_INJ_ITCM 1
`define DKD_ECC_INJ_DDOUBLE 4
`define DKD_ECC_INJ_IDOUBLE 5
`define DKD_ECC_WALK_DTCM 0
`define DKD_ECC_WALK_ITCM 1
`define DKD_ECC_WALK_ROWS 2048

// intc source configuration fields
`define DKD_INTC_PRIO 3:0
`define DKD_INTC_EDGE 4
`define DKD_INTC_EN 5
`define DKD_INTC_TARGET 9:8

// axi
`define DKD_MAXI_IDW 3
`define DKD_MAXI_DW 128
`define DKD_SAXI_IDW 4
`define DKD_SAXI_DW 64
`define DKD_AXI_AW 32
`define DKD_AXI_RESP_OKAY 2'b00
`define DKD_AXI_RESP_SLVERR 2'b10
`define DKD_AXI_RESP_DECERR 2'b11
`define DKD_AXI_BURST_FIXED 2'b00
`define DKD_AXI_BURST_INCR 2'b01
`define DKD_AXI_BURST_WRAP 2'b10
`define DKD_RID_MSHR0 3'd0
`define DKD_RID_IFILL0 3'd4
`define DKD_RID_PDEV 3'd6
`define DKD_RID_SDEV 3'd7
`define DKD_WID_DEV 3'd0
`define DKD_WID_WB0 3'd4

`endif
