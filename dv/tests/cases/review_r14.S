.include "dkd_test.inc"

  test_begin

.equ PROGRESS1, DKD_DEV_BASE + 0x2100
.equ CFG_EDGE9_CTX1, 1 | DKD_INTC_EDGE | DKD_INTC_EN | (1 << DKD_INTC_TARGET_SHIFT)
.equ CODE9, CAUSE_IRQ + IRQ_CODE_SRC0 + 9
.equ ROUNDS, 3
.equ STATE_WFI, 3

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

test_main:
  li32 s0, DKD_SYS_BASE
  li32 s1, DKD_TB_IRQ_LO
  li32 s9, PROGRESS1
  pkt "addi s2, x0, 1", "addi s3, x0, 1 << 9"

# each round waits for context 1 to sleep, then pulses its edge source once
primary_round:
  pkt "addi s8, x0, 1000"
wait_sleep:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, DKD_SR_CTX_STATE(s0)"
  pkt "srli a0, a0, 4", nop, nop, "beq s8, x0, sleep_timeout"
  pkt "andi a0, a0, 7"
  pkt "addi a1, x0, STATE_WFI"
  pkt nop, nop, nop, "bne a0, a1, wait_sleep"

  pkt nop, nop, nop, "sw s3, 0(s1)"
  pkt nop, nop, nop, "sw x0, 0(s1)"

# context 1 reports the round once it has left its wait loop
  pkt "addi s8, x0, 1000"
wait_progress:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, 0(s9)"
  pkt nop, nop, nop, "beq a0, s2, round_done"
  pkt nop, nop, nop, "bne s8, x0, wait_progress"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
round_done:
  pkt "addi s2, s2, 1", "addi a2, x0, ROUNDS + 1"
  pkt nop, nop, nop, "bne s2, a2, primary_round"
  pkt nop, nop, nop, "jal x0, test_pass"

sleep_timeout:
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"

# context 1 sleeps in a wfi loop that only the handler's count can end
ctx1_main:
  li32 t0, ctx1_handler
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  li32 s1, PROGRESS1
  pkt "addi a0, x0, CFG_EDGE9_CTX1", "lui a1, %hi(MIE_MEIE)"
  pkt "addi a1, a1, %lo(MIE_MEIE)", nop, nop, "sw a0, 36(s0)"
  pkt nop, nop, nop, "csrw mie, a1"
  pkt "addi s2, x0, 0", "addi s3, x0, 1", nop, "csrsi mstatus, MSTATUS_MIE"

sleep:
  pkt nop, nop, nop, "wfi"
after_wfi:
  pkt nop, nop, nop, "bne s2, s3, sleep"

  check_eq s8, CODE9
  check_eq s9, after_wfi
  check_reg s2, s3
  pkt nop, nop, nop, "csrr a2, mstatus"
  pkt "andi a2, a2, MSTATUS_MIE"
  check_eq a2, MSTATUS_MIE
  pkt nop, nop, nop, "sw s3, 0(s1)"
  pkt "addi s3, s3, 1", "addi a3, x0, ROUNDS + 1"
  pkt nop, nop, nop, "bne s3, a3, sleep"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

ctx1_handler:
  pkt "addi s2, s2, 1", nop, nop, "csrr s8, mcause"
  pkt nop, nop, nop, "csrr s9, mepc"
  pkt nop, nop, nop, "mret"

  test_end
