.include "dkd_test.inc"

  test_begin

.equ DONE1, DKD_DEV_BASE + 0x2100
.equ ROUNDS, 6
.equ TRAPS_PER_ROUND, 7

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

# primary packets that keep slot 3, and mostly slot 2, away from context 1,
# so that its slot-3 operation issues after the others
.macro busy_3
  pkt nop, nop, nop, "bne x0, x0, never_taken"
.endm
.macro busy_23
  pkt nop, nop, "dmac acc3, s4, s5", "bne x0, x0, never_taken"
.endm
.macro busy_13
  pkt nop, "addi t1, t1, 1", nop, "bne x0, x0, never_taken"
.endm

.macro busy_round
  .rept 8
  busy_3
  .endr
  .rept 6
  busy_23
  .endr
  .rept 4
  busy_13
  .endr
.endm

  .text
test_main:
  li32 s4, 0x00030007
  li32 s5, 0x00050002
  li32 s9, DONE1
  pkt "addi s8, x0, 2000", "addi t1, x0, 0", "accclr acc3"

primary_loop:
  busy_round
  pkt nop, nop, nop, "lw a0, 0(s9)"
  pkt "addi s8, s8, -1", nop, nop, "bne a0, x0, primary_done"
  pkt nop, nop, nop, "bne s8, x0, primary_loop"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

primary_done:
  check_eq a0, 1
  pkt nop, nop, nop, "jal x0, test_pass"

never_taken:
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"

# after each trap: the recorded cause, epc and tval, and none of the
# packet's other writes
.macro check_last_trap cause, epc, tval
  check_eq s8, \cause
  check_eq s9, \epc
  check_eq s10, \tval
  check_eq a0, 100
  check_eq a1, 200
  check_eq a2, 3
  check_eq ra, 0x5A5A
.endm

ctx1_main:
  li32 t0, ctx1_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s1, trap_data
  li32 s2, jump_base
  li32 a4, 0x0BADF00D
  li32 a6, 0x00020003
  li32 ra, 0x5A5A
  pkt "addi a0, x0, 100", "addi a1, x0, 200", "accw acc0, a6"
  pkt "addi a2, x0, 3", "addi a3, x0, 5"
  pkt "addi a5, x0, 1000", "addi s6, x0, ROUNDS"
  pkt "addi s7, x0, 0"

trap_round:
trap_load_misaligned:
  pkt "addi a0, a0, 1", "addi a1, a1, 1", "mul a2, a2, a3", "lw a4, 1(s1)"
  check_last_trap CAUSE_LOAD_MISALIGN, trap_load_misaligned, trap_data + 1

trap_store_misaligned:
  pkt "addi a0, a0, 1", "addi a1, a1, 1", "dmac acc0, a2, a3", "sw a4, 2(s1)"
  check_last_trap CAUSE_STORE_MISALIGN, trap_store_misaligned, trap_data + 2

trap_ecall:
  pkt "addi a0, a0, 1", "addi a1, a1, 1", "div a5, a5, a3", "ecall"
  check_last_trap CAUSE_ECALL_M, trap_ecall, 0

trap_load_fault:
  pkt "addi a0, a0, 1", "addi a1, a1, 1", "mul a2, a2, a3", "lw a4, 0(x0)"
  check_last_trap CAUSE_LOAD_FAULT, trap_load_fault, 0

trap_store_fault:
  pkt "addi a0, a0, 1", "addi a1, a1, 1", "dmul acc0, a2, a3", "sw a4, 16(x0)"
  check_last_trap CAUSE_STORE_FAULT, trap_store_fault, 16

trap_jump_misaligned:
  pkt "addi a0, a0, 1", "addi a1, a1, 1", "mulhu a2, a2, a3", "jalr ra, 4(s2)"
  check_last_trap CAUSE_INSN_MISALIGN, trap_jump_misaligned, jump_base + 4

trap_break:
  pkt "addi a0, a0, 1", "addi a1, a1, 1", "remu a5, a5, a3", "ebreak"
  check_last_trap CAUSE_BREAK, trap_break, 0

  pkt "addi s6, s6, -1"
  pkt nop, nop, nop, "bne s6, x0, trap_round"

# none of the trapped stores, accumulator writes or divides took effect
  check_eq s7, ROUNDS * TRAPS_PER_ROUND
  pkt nop, nop, "accr s3, acc0", "lw a6, 0(s1)"
  check_eq s3, 0x00020003
  check_eq a6, 0x11111111
  pkt nop, nop, "accrh s3, acc0", "lw a6, 4(s1)"
  check_eq s3, 0
  check_eq a6, 0x22222222
  check_eq a5, 1000
  check_eq a4, 0x0BADF00D

  pkt "addi a0, x0, 1", "lui s11, %hi(DONE1)"
  pkt "addi s11, s11, %lo(DONE1)"
  pkt nop, nop, nop, "sw a0, 0(s11)"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

# records cause, epc and tval and resumes after the trapped packet
ctx1_trap:
  pkt "addi s7, s7, 1", nop, nop, "csrr s8, mcause"
  pkt nop, nop, nop, "csrr s9, mepc"
  pkt nop, nop, nop, "csrr s10, mtval"
  pkt "addi t3, s9, 16"
  pkt nop, nop, nop, "csrw mepc, t3"
  pkt nop, nop, nop, "mret"

# the misaligned jump targets 4 bytes past this packet
jump_base:
  pkt "addi t5, x0, 0x7E2", nop, nop, "jal x0, test_fail"

  test_end

  .data
  .balign 16
trap_data:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444
