.include "dkd_test.inc"

.equ PRIMARY_ROUNDS, 12000
.equ SECONDARY_ROUNDS, 2000
.equ BLOCK_BYTES, 512
.equ DEBUG_WORDS, 0x00038000
.equ POLLS, 0x40000

# entry points, the boot address or DBG_PC chooses one
  .section .text.boot, "ax"
  .globl _start
_start:
  pkt nop, nop, nop, "jal x0, primary_main"
  pkt nop, nop, nop, "jal x0, secondary_main"
  pkt nop, nop, nop, "jal x0, forever_main"
  pkt nop, nop, nop, "jal x0, park_main"
  pkt nop, nop, nop, "jal x0, test_pass"
  pkt nop, nop, nop, "jal x0, check_words"

unexpected_trap:
  pkt nop, nop, nop, "csrr t5, mcause"
  pkt "addi t5, t5, 0x700"
  pkt nop, nop, nop, "jal x0, test_fail"

  .text

# s0 table, s1 own block, s3 context, s9 the words of the debugger
setup:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  pkt nop, nop, nop, "csrr s3, mhartid"
  li32 s0, table
  li32 s1, blocks
  li32 s9, DEBUG_WORDS
  pkt "slli a0, s3, 9", "slli a1, s3, 6"
  pkt "add s1, s1, a0", "add s9, s9, a1", nop, "jalr x0, 0(ra)"

primary_main:
  pkt nop, nop, nop, "jal ra, setup"
  li32 s2, PRIMARY_ROUNDS
  pkt nop, nop, nop, "jal ra, work"

# the secondaries' done flags
  li32 s6, POLLS
  li32 a0, done
  pkt "addi a1, x0, 0", "addi a2, x0, 1"
wait_done:
  pkt "addi a1, a1, 1", nop, nop, "lw a3, 4(a0)"
  pkt nop, nop, nop, "lw a4, 8(a0)"
  pkt nop, nop, nop, "lw a5, 12(a0)"
  pkt "and a3, a3, a4", nop, nop, "beq a1, s6, done_timeout"
  pkt "and a3, a3, a5"
  pkt nop, nop, nop, "bne a3, a2, wait_done"
  pkt nop, nop, nop, "jal x0, test_pass"

done_timeout:
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

secondary_main:
  pkt nop, nop, nop, "jal ra, setup"
  li32 s2, SECONDARY_ROUNDS
  pkt nop, nop, nop, "jal ra, work"
  li32 a0, done
  pkt "slli a1, s3, 2", "addi a2, x0, 1"
  pkt "add a0, a0, a1"
  pkt nop, nop, nop, "sw a2, 0(a0)"
park:
  pkt nop, nop, nop, "wfi"
  pkt nop, nop, nop, "jal x0, park"

park_main:
  pkt nop, nop, nop, "jal ra, setup"
  pkt nop, nop, nop, "jal x0, park"

# s2 starts at 0, so the loop runs until the debugger takes the context away
forever_main:
  pkt nop, nop, nop, "jal ra, setup"
  pkt "addi s2, x0, 0", nop, nop, "jal ra, work"
  pkt nop, nop, nop, "jal x0, park"

# s2 rounds over the table and the own block, one word of each bank in turn.
# The halfword store is a read-modify-write in its bank
work:
  pkt "andi a1, s4, 2044", "andi a2, s4, 252"
  pkt "add a1, a1, s0", "add a2, a2, s1"
  pkt "addi s4, s4, 4", nop, nop, "lw a3, 0(a1)"
  pkt nop, nop, nop, "lw a4, 8(a1)"
  pkt nop, nop, nop, "sw a3, 0(a2)"
  pkt "add s5, s5, a4", nop, nop, "sh s5, 6(a2)"
  pkt nop, nop, nop, "lw a5, 0(a2)"
  pkt "addi s2, s2, -1", nop, nop, "bne a5, a3, store_lost"
  pkt nop, nop, nop, "bne s2, x0, work"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

store_lost:
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"

# entered from the debugger, which writes the four words at s9 and their
# expected values into s6, s7, s8 and s10, and counts passes in s11
check_words:
  pkt nop, nop, nop, "lw t0, 0(s9)"
  pkt nop, nop, nop, "lw t1, 4(s9)"
  pkt nop, nop, nop, "lw t2, 8(s9)"
  pkt nop, nop, nop, "lw a6, 12(s9)"
  check_reg t0, s6
  check_reg t1, s7
  check_reg t2, s8
  check_reg a6, s10
  pkt "addi s11, s11, 1", nop, nop, "jal ra, work"
  pkt nop, nop, nop, "jal x0, park"

  test_end

# the table stays at the start of the d-tcm, where the testbench reads it over
# dma while the contexts load it
  .section .rodata
  .balign 16
table:
  .set value, 0x13579BDF
  .rept 520
  .word value
  .set value, (value * 1103515245 + 12345) & 0xFFFFFFFF
  .endr

  .data
  .balign 16
done:
  .word 0, 0, 0, 0

  .bss
  .balign 16
blocks:
  .space 4 * BLOCK_BYTES
