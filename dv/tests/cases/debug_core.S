.include "dkd_test.inc"

  test_begin

# context 0 drives the debug registers of context 1 through core stores
.equ DBG_CTRL, 0x00
.equ DBG_STATUS, 0x04
.equ DBG_PC, 0x08
.equ DBG_CAUSE, 0x0C
.equ DBG_CFG, 0x18
.equ BP_ADDR0, 0x00
.equ BP_CTRL0, 0x04
.equ WP_ADDR0, 0x20
.equ WP_CTRL0, 0x24
.equ CAUSE_REQ, 0x01
.equ CAUSE_STEP, 0x04
.equ CAUSE_BP, 0x08
.equ CAUSE_WP, 0x10
.equ CAUSE_EBREAK, 0x20

# poll DBG_STATUS of context 1 until it is halted and quiet
.macro wait_halted
.Lwait\@:
  pkt nop, nop, nop, "lw a0, DBG_STATUS(s0)"
  pkt "andi a0, a0, 1"
  pkt nop, nop, nop, "beq a0, x0, .Lwait\@"
.endm

.macro expect_halt cause, pc
  wait_halted
  pkt nop, nop, nop, "lw a1, DBG_CAUSE(s0)"
  check_eq a1, \cause
  pkt nop, nop, nop, "lw a1, DBG_PC(s0)"
  check_eq a1, \pc
.endm

  .text
test_main:
  li32 s0, DKD_SYS_BASE + 0x2100
  li32 s1, DKD_SYS_BASE + 0x2400
  li32 s2, wp_word

# halt the free context, give it a pc and a breakpoint, and start it
  pkt "addi a0, x0, 1"
  pkt nop, nop, nop, "sw a0, DBG_CTRL(s0)"
  wait_halted
  li32 a0, target_start
  pkt nop, nop, nop, "sw a0, DBG_PC(s0)"
  pkt nop, nop, nop, "lw a1, DBG_PC(s0)"
  check_eq a1, target_start
  li32 a0, target_bp
  pkt nop, nop, nop, "sw a0, BP_ADDR0(s1)"
  pkt "addi a0, x0, 2"
  pkt nop, nop, nop, "sw a0, BP_CTRL0(s1)"
  pkt nop, nop, nop, "sw a0, DBG_CTRL(s0)"
  expect_halt CAUSE_BP, target_bp

# a step runs the breakpoint packet alone
  pkt "addi a0, x0, 4"
  pkt nop, nop, nop, "sw a0, DBG_CTRL(s0)"
  expect_halt CAUSE_STEP, target_bp + 16
  pkt nop, nop, nop, "sw x0, BP_CTRL0(s1)"

# a store watchpoint stops the store before the store buffer
  pkt nop, nop, nop, "sw s2, WP_ADDR0(s1)"
  li32 a0, 0x202
  pkt nop, nop, nop, "sw a0, WP_CTRL0(s1)"
  pkt "addi a0, x0, 2"
  pkt nop, nop, nop, "sw a0, DBG_CTRL(s0)"
  expect_halt CAUSE_WP, target_wp
  pkt nop, nop, nop, "lw a1, 0(s2)"
  check_eq a1, 0x0BADF00D

# the first packet after a resume skips the watchpoint, then ebreak halts
  pkt "addi a0, x0, 1"
  pkt nop, nop, nop, "sw a0, DBG_CFG(s0)"
  pkt "addi a0, x0, 2"
  pkt nop, nop, nop, "sw a0, DBG_CTRL(s0)"
  expect_halt CAUSE_EBREAK, target_ebreak
  pkt nop, nop, nop, "lw a1, 0(s2)"
  check_eq a1, 0x55

# past the ebreak, the context sleeps and a request halts it
  li32 a0, target_sleep
  pkt nop, nop, nop, "sw a0, DBG_PC(s0)"
  pkt "addi a0, x0, 2"
  pkt nop, nop, nop, "sw a0, DBG_CTRL(s0)"
  pkt nop, nop, nop, "sw x0, WP_CTRL0(s1)"
  li32 s3, DKD_SYS_BASE + DKD_SR_CTX_STATE
.Lsleep_wait:
  pkt nop, nop, nop, "lw a0, 0(s3)"
  pkt "srli a0, a0, 4"
  pkt "andi a0, a0, 7"
  pkt "addi a1, a0, -3"
  pkt nop, nop, nop, "bne a1, x0, .Lsleep_wait"
  pkt "addi a0, x0, 1"
  pkt nop, nop, nop, "sw a0, DBG_CTRL(s0)"
  expect_halt CAUSE_REQ, target_sleep + 16
  pkt nop, nop, nop, "jal x0, test_pass"

# context 1
  .balign 16
target_start:
  pkt "addi a1, x0, 1"
  pkt "addi a2, x0, 2"
target_bp:
  pkt "addi a3, x0, 3"
  pkt "addi a4, x0, 4"
  pkt "lui s2, %hi(wp_word)"
  pkt "addi s2, s2, %lo(wp_word)", "addi a5, x0, 0x55"
target_wp:
  pkt nop, nop, nop, "sw a5, 0(s2)"
  pkt "addi a6, x0, 6"
target_ebreak:
  pkt nop, nop, nop, "ebreak"
  pkt nop, nop, nop, "jal x0, target_ebreak"
target_sleep:
  pkt nop, nop, nop, "wfi"
  pkt nop, nop, nop, "jal x0, target_sleep"

  test_end

  .data
  .balign 16
wp_word:
  .word 0x0BADF00D
