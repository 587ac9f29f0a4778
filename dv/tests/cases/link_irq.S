.include "dkd_test.inc"

  test_begin

.equ BLOCKS, 128
.equ PASSES, 32
.equ OLD, -0x667
.equ CFG_EDGE, 1 | DKD_INTC_EDGE | DKD_INTC_EN

# source 5 pulses every 23 cycles (irq_train in the test list), so entries
# fall before some of the jumps below, and each of those runs again after mret

# a jump over one packet that runs once, its target reading the link
.macro skip_block
  pkt nop, nop, nop, "jal x6, 1f"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
1:
  pkt "add s2, s2, x6", "xor s3, s3, x6", "mul a3, x6, s6", "sw x6, 0(s9)"
  pkt "add s4, s4, a3", "addi s9, s9, 4"
.endm

  .text
test_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  pkt "addi a0, x0, CFG_EDGE", "addi s1, x0, 0"
  pkt nop, nop, nop, "sw a0, 20(s0)"
  li32 a0, irq_handler
  pkt nop, nop, nop, "csrw mtvec, a0"
  li32 a0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, a0"
  li32 s9, skip_words
  pkt "addi s6, x0, 3", "addi s2, x0, 0"
  pkt "addi s3, x0, 0", "addi s4, x0, 0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"

blocks:
.rept BLOCKS
  skip_block
.endr

# links of block k are blocks + 16 + 64 k
  li32 a0, blocks + 16
  li32 a1, 64 * BLOCKS * (BLOCKS - 1) / 2
  pkt "slli a2, a0, 7"
  pkt "add a2, a2, a1"
  check_reg s2, a2
  pkt "slli a3, a2, 1"
  pkt "add a3, a3, a2"
  check_reg s4, a3
  li32 s0, skip_words
  pkt "addi s10, x0, BLOCKS"
2:
  pkt nop, nop, nop, "lw a4, 0(s0)"
  check_reg a4, a0
  pkt "addi s0, s0, 4", "addi s10, s10, -1", nop, nop
  pkt "addi a0, a0, 64", nop, nop, "bne s10, x0, 2b"

# predicted calls and jumps to the next packet, under the same entries
  pkt "addi s7, s1, 0", "addi s10, x0, PASSES"
  pkt "addi s2, x0, 0"
  pkt "addi s4, x0, 0", "addi s5, x0, 0"
call_loop:
  pkt "addi ra, x0, OLD", "addi x6, x0, OLD"
  pkt nop, nop, nop, "jal ra, leaf"
call_back:
  pkt nop, nop, nop, "jal x6, call_next"
call_next:
  pkt "add s4, s4, x6", "sub s5, s5, x6", "mul a3, s6, x6"
  pkt "add s4, s4, a3", "addi s10, s10, -1"
  pkt nop, nop, nop, "bne s10, x0, call_loop"

  li32 a0, call_back
  li32 a1, call_next
  pkt "slli a0, a0, 5", "slli a1, a1, 5"
  check_reg s2, a0
  pkt "sub a2, x0, a1", "slli a3, a1, 2"
  check_reg s5, a2
  check_reg s4, a3

# entries in both parts
  pkt "sltiu a0, s7, 16", "sub a1, s1, s7"
  check_eq a0, 0
  pkt "sltiu a1, a1, 4"
  check_eq a1, 0
  pkt nop, nop, nop, "jal x0, test_pass"

leaf:
  pkt "add s2, s2, ra", nop, nop, "jalr x0, 0(ra)"

irq_handler:
  pkt "addi s1, s1, 1"
  pkt nop, nop, nop, "mret"

  test_end

  .data
  .balign 16
skip_words:
  .space 4 * BLOCKS
