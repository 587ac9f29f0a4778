.include "dkd_test.inc"

.equ INCREMENTS, 24
.equ POLLS, 0x4000

  .section .text.boot, "ax"
  .globl _start
_start:
  pkt nop, nop, nop, "jal x0, primary_main"
  pkt nop, nop, nop, "jal x0, contender"
  pkt nop, nop, nop, "jal x0, contender"
  pkt nop, nop, nop, "jal x0, contender"

unexpected_trap:
  pkt nop, nop, nop, "csrr t5, mcause"
  pkt "addi t5, t5, 0x700"
  pkt nop, nop, nop, "jal x0, test_fail"

  .text

# every context takes the lock INCREMENTS times with lr.w and sc.w, and
# inside it adds one to the shared counter and to its own tally. The holder
# writes its context number plus one into the lock word
contender:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  pkt nop, nop, nop, "csrr s3, mhartid"
  li32 s0, lock_word
  li32 s1, counter
  li32 s6, POLLS
  pkt "addi s2, x0, INCREMENTS", "addi s7, s3, 1"
  pkt "slli a0, s3, 2", "slli s8, s3, 1"
  pkt "add s4, s1, a0"

take:
  pkt "addi s5, x0, 0"
acquire:
  pkt "addi s5, s5, 1", nop, nop, "lr.w a0, (s0)"
  pkt nop, nop, nop, "beq s5, s6, lock_timeout"
  pkt nop, nop, nop, "bne a0, x0, acquire"
  pkt nop, nop, nop, "sc.w a1, s7, (s0)"
  pkt nop, nop, nop, "bne a1, x0, acquire"

  pkt nop, nop, nop, "lw a2, 0(s1)"
  pkt nop, nop, nop, "lw a3, 16(s4)"
  pkt nop, nop, nop, "lw a4, 0(s0)"
  pkt "addi a2, a2, 1", "addi a3, a3, 1"
  pkt nop, nop, nop, "sw a2, 0(s1)"
  pkt nop, nop, nop, "sw a3, 16(s4)"
  check_reg a4, s7
  pkt nop, nop, nop, "sw x0, 0(s0)"

# a pause that differs between contexts
  pkt "addi a5, s8, 1"
pause:
  pkt "addi a5, a5, -1"
  pkt nop, nop, nop, "bne a5, x0, pause"

  pkt "addi s2, s2, -1"
  pkt nop, nop, nop, "bne s2, x0, take"
  pkt "addi a5, x0, 1"
  pkt nop, nop, nop, "sw a5, 48(s4)"
  pkt nop, nop, nop, "beq s3, x0, primary_check"
contender_idle:
  pkt nop, nop, nop, "jal x0, contender_idle"

lock_timeout:
  pkt "addi t5, s3, 0x7E0", nop, nop, "jal x0, test_fail"

primary_main:
  pkt nop, nop, nop, "jal x0, contender"

# the secondaries' done flags, then the counter and every tally
primary_check:
  pkt "addi s5, x0, 0", "addi a1, x0, 1"
wait_done:
  pkt "addi s5, s5, 1", nop, nop, "lw a5, 52(s1)"
  pkt nop, nop, nop, "lw a6, 56(s1)"
  pkt nop, nop, nop, "lw a7, 60(s1)"
  pkt "and a5, a5, a6", nop, nop, "beq s5, s6, lock_timeout"
  pkt "and a5, a5, a7"
  pkt nop, nop, nop, "bne a5, a1, wait_done"
  pkt nop, nop, nop, "lw a2, 0(s1)"
  check_eq a2, 4 * INCREMENTS
  pkt nop, nop, nop, "lw a2, 16(s1)"
  check_eq a2, INCREMENTS
  pkt nop, nop, nop, "lw a2, 20(s1)"
  check_eq a2, INCREMENTS
  pkt nop, nop, nop, "lw a2, 24(s1)"
  check_eq a2, INCREMENTS
  pkt nop, nop, nop, "lw a2, 28(s1)"
  check_eq a2, INCREMENTS
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_eq a2, 0
  pkt nop, nop, nop, "jal x0, test_pass"

  test_end

# the lock has a granule of its own, the counter, tallies and done flags
# share the next ones
  .data
  .balign 16
lock_word:
  .word 0, 0, 0, 0
counter:
  .word 0, 0, 0, 0
  .word 0, 0, 0, 0
  .word 0, 0, 0, 0
  .word 0, 0, 0, 0
