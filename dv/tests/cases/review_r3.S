.include "dkd_test.inc"

  test_begin

.equ DONE1, DKD_DEV_BASE + 0x2100
.equ LOOPS, 64

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

# primary packets that hold slot 2 or leave only slot 2 free, in runs of one
# to three cycles, so that a secondary mac packet splits around slot 2
.macro hold_2
  pkt nop, nop, "dmac acc3, s4, s5", nop
.endm
.macro hold_013
  pkt "addi t0, t0, 1", "addi t1, t1, 1", nop, "bne x0, x0, never_taken"
.endm

.macro hold_round
  hold_2
  hold_013
  hold_2
  hold_2
  hold_013
  hold_013
  hold_2
  hold_2
  hold_2
  hold_013
  hold_2
  hold_013
  hold_013
  hold_013
.endm

  .text
test_main:
  li32 s4, 0x00030007
  li32 s5, 0x00050002
  li32 s9, DONE1
  pkt "addi s8, x0, 2000", "addi t1, x0, 0", "accclr acc3"

primary_loop:
  hold_round
  hold_round
  pkt nop, nop, nop, "lw a0, 0(s9)"
  pkt "addi s8, s8, -1", nop, nop, "bne a0, x0, primary_done"
  pkt nop, nop, nop, "bne s8, x0, primary_loop"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

primary_done:
  check_eq a0, 1
  pkt nop, nop, nop, "jal x0, test_pass"

never_taken:
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"

# back-to-back macs into one accumulator, the second in a packet whose alu
# operation can issue while slot 2 is held
ctx1_main:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s1, mac_data
  li32 a2, 0x7FFF8001
  li32 a3, 0x7FFF7FFF
  li32 a5, 0x80000123
  li32 a6, 0x00017FFF
  pkt "addi s6, x0, LOOPS", "addi a4, x0, 3", "accclr acc0"
  pkt "addi a7, x0, 0", "addi s2, x0, 0", "accclr acc1"
  pkt "addi s3, x0, 0"

mac_loop:
  pkt nop, nop, "dmac acc0, a2, a3", nop
  pkt "addi a4, a4, 0x101", nop, "dmac acc0, a4, a5", nop
  pkt "xor a2, a2, a4", "addi a3, a3, 17", "dmacsub acc0, a2, a6", "sw a4, 0(s1)"
  pkt "addi a6, a6, -5", nop, "dmacu acc0, a6, a3", nop
  pkt nop, nop, "accr a7, acc0", nop
  pkt "add s2, s2, a7", nop, "dmul acc1, a7, a5", nop
  pkt "slli a5, a5, 1", "addi s3, s3, 1", "dmac acc1, a5, a6", "sw s2, 4(s1)"
  pkt nop, "ori a5, a5, 1", "dmacsubu acc1, a4, a3", nop
  pkt nop, nop, "accrh s7, acc0", nop
  pkt "add s2, s2, s7", nop, "accw acc2, a7", nop
  pkt "addi s3, s3, 2", nop, "dmac acc2, a2, a2", nop
  pkt "addi s6, s6, -1", nop, "accext s8, acc2, 3", "bne s6, x0, mac_loop"

  pkt nop, nop, "accr a0, acc0", "sw s8, 8(s1)"
  pkt nop, nop, "accrh a1, acc0", "sw a0, 12(s1)"
  pkt nop, nop, "accr a0, acc1", "sw a1, 16(s1)"
  pkt nop, nop, "accrh a1, acc1", "sw a0, 20(s1)"
  pkt "addi a0, x0, 1", "lui s11, %hi(DONE1)", nop, "sw a1, 24(s1)"
  pkt "addi s11, s11, %lo(DONE1)"
  pkt nop, nop, nop, "sw a0, 0(s11)"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

  test_end

  .data
  .balign 16
mac_data:
  .space 32
