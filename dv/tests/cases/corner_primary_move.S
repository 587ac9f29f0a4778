.include "dkd_test.inc"

  test_begin

.equ DONE1, DKD_DEV_BASE + 0x2100
.equ LOOPS, 400

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

# primary packets that leave chosen slots free. the slot-3 operation is a
# branch that is never taken, so it takes the slot without a result or an access
.macro busy_023
  pkt "addi t0, t0, 1", nop, "dmac acc3, s4, s5", "bne x0, x0, never_taken"
.endm
.macro busy_13
  pkt nop, "addi t1, t1, 1", nop, "bne x0, x0, never_taken"
.endm
.macro busy_012
  pkt "addi t0, t0, 1", "addi t1, t1, 1", "dmac acc3, s4, s5", nop
.endm
.macro busy_23
  pkt nop, nop, "dmac acc3, s4, s5", "bne x0, x0, never_taken"
.endm
.macro busy_3
  pkt nop, nop, nop, "bne x0, x0, never_taken"
.endm
.macro busy_2
  pkt nop, nop, "dmac acc3, s4, s5", nop
.endm

.macro busy_round
  .rept 6
  busy_023
  .endr
  .rept 4
  busy_13
  .endr
  .rept 5
  busy_012
  .endr
  .rept 3
  busy_23
  .endr
  .rept 5
  busy_3
  .endr
  .rept 3
  busy_2
  .endr
.endm

  .text
test_main:
  li32 s0, DKD_SYS_BASE
  li32 s4, 0x00030007
  li32 s5, 0x00050002
  li32 s9, DONE1
  pkt "addi s8, x0, 2000", "addi s7, x0, 0", "accclr acc3"
  pkt "addi t1, x0, 0"

# each round moves the primary role to context 1 and back through the system
# register, which context 0 keeps issuing behind, so the move lands while a
# packet is partly issued. it then moves through the csr, to free context 2
# and back
primary_loop:
  busy_round
  pkt "addi a1, x0, 1", "addi s7, s7, 1"
  pkt nop, nop, nop, "sw a1, DKD_SR_PRIMARY(s0)"
  busy_round
  pkt nop, nop, nop, "lw a2, DKD_SR_PRIMARY(s0)"
  pkt nop, nop, nop, "bne a2, a1, wrong_primary"
  pkt nop, nop, nop, "csrr a2, primary"
  pkt nop, nop, nop, "bne a2, a1, wrong_primary"
  pkt nop, nop, nop, "sw x0, DKD_SR_PRIMARY(s0)"
  busy_round
  pkt nop, nop, nop, "lw a2, DKD_SR_PRIMARY(s0)"
  pkt nop, nop, nop, "bne a2, x0, wrong_primary"
  pkt nop, nop, nop, "csrw primary, a1"
  busy_round
  pkt nop, nop, nop, "csrrw a2, primary, x0"
  pkt nop, nop, nop, "bne a2, a1, wrong_primary"
  pkt "addi a1, x0, 2"
  pkt nop, nop, nop, "csrw primary, a1"
  .rept 4
  busy_023
  .endr
  pkt nop, nop, nop, "csrrw a2, primary, x0"
  pkt nop, nop, nop, "bne a2, a1, wrong_primary"
  pkt nop, nop, nop, "lw a0, 0(s9)"
  pkt "addi s8, s8, -1", nop, nop, "bne a0, x0, primary_done"
  pkt nop, nop, nop, "bne s8, x0, primary_loop"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

primary_done:
  check_eq a0, 1
  pkt nop, nop, nop, "csrr a2, primary"
  check_eq a2, 0
  pkt nop, nop, nop, "lw a2, DKD_SR_PRIMARY(s0)"
  check_eq a2, 0
  pkt "sltiu a3, s7, 3"
  check_eq a3, 0
  pkt nop, nop, nop, "jal x0, test_pass"

wrong_primary:
  pkt "addi t5, x0, 0x7E2", nop, nop, "jal x0, test_fail"

never_taken:
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"

# every later position reads a register that another position of the same
# packet writes, so a split packet must still read the values from before it
ctx1_main:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s1, war_data
  li32 a0, 0x12345678
  li32 a1, 0x0F0F1234
  li32 a2, 0x00007FFF
  li32 a3, 0x80000001
  li32 a4, 0x00010003
  li32 a5, 0xFFFF0002
  li32 a6, 0x13579BDF
  li32 a7, 0x2468ACE0
  li32 s2, 0x00000011
  li32 s3, 0x00C0FFEE
  pkt "addi s6, x0, LOOPS", "addi s4, x0, 5", "accclr acc0"
  pkt "addi s5, x0, -9", nop, "accclr acc1", "sw a7, 0(s1)"

war_loop:
  pkt "addi a0, a1, 1", "addi a1, a0, 2", "mul a2, a0, a1", "sw a0, 0(s1)"
  pkt "add a3, a2, a4", "xor a5, a3, a4", "mul a4, a3, a5", "sw a4, 4(s1)"
  pkt "add a6, a7, a0", "sub a0, a6, a7", "dmac acc0, a6, a0", "lw a7, 0(s1)"
  pkt "addi s2, s3, 7", "slli s3, s2, 1", "accr s4, acc0", "sw s4, 8(s1)"
  pkt "xor s5, s4, a0", "sub s4, s5, s2", "dmul acc1, s5, s4", "sh s5, 12(s1)"
  pkt "add a4, a4, s5", "addi a1, a4, 3", "mulh s2, a4, a1", "sb a4, 13(s1)"
  pkt "addi s6, s6, -1", "add a2, s6, a2", nop, "bne s6, x0, war_loop"

  pkt nop, nop, "accr s7, acc1", "lw s8, 4(s1)"
  pkt nop, nop, "accrh s9, acc1", "lw s10, 12(s1)"
  pkt "addi a0, x0, 1", "lui s11, %hi(DONE1)"
  pkt "addi s11, s11, %lo(DONE1)"
  pkt nop, nop, nop, "sw a0, 0(s11)"
# context 1 can hold the primary role when it gets here, and a primary that
# spins on slot 3 would keep context 0 from ever issuing, so it sleeps instead
ctx1_idle:
  pkt nop, nop, nop, "wfi"
  pkt nop, nop, nop, "jal x0, ctx1_idle"

  test_end

  .data
  .balign 16
war_data:
  .space 32
