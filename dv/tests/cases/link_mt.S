.include "dkd_test.inc"

  test_begin

.equ PASSES, 8
.equ OLD, -0x667
.equ DONE_BASE, DKD_DEV_BASE + 0x2100
.equ DBG_CTRL1, DKD_SYS_BASE + 0x2100
.equ HALT, 1
.equ RESUME, 2
.equ ROUND_LIMIT, 400

# contexts 1 to 3 are started at 0x100, 0x200 and 0x300 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt "addi s1, x0, 1", nop, nop, "jal x0, secondary_main"
  .balign 256
  pkt "addi s1, x0, 2", nop, nop, "jal x0, secondary_main"
  .balign 256
  pkt "addi s1, x0, 3", nop, nop, "jal x0, secondary_main"
  .text

# primary packets that leave chosen slots free. the slot-3 branch is never
# taken, so it holds the slot without a result
.macro busy_023
  pkt "addi t0, t0, 1", nop, "dmac acc3, s4, s5", "bne x0, x0, never_taken"
.endm
.macro busy_13
  pkt nop, "addi t1, t1, 1", nop, "bne x0, x0, never_taken"
.endm
.macro busy_012
  pkt "addi t0, t0, 1", "addi t1, t1, 1", "dmac acc3, s4, s5", nop
.endm
.macro busy_3
  pkt nop, nop, nop, "bne x0, x0, never_taken"
.endm

.macro busy_round
  .rept 5
  busy_023
  .endr
  .rept 3
  busy_13
  .endr
  .rept 4
  busy_012
  .endr
  .rept 4
  busy_3
  .endr
.endm

# the primary reads no link, so the first mismatch is a secondary's. it
# halts and resumes context 1 with stores to its debug control register
test_main:
  li32 s4, 0x00030007
  li32 s5, 0x00050002
  li32 s9, DONE_BASE
  li32 s10, DBG_CTRL1
  pkt "addi s8, x0, ROUND_LIMIT", "addi t1, x0, 0", "accclr acc3"
  pkt "addi a4, x0, HALT", "addi a5, x0, RESUME"

primary_loop:
  busy_round
  pkt nop, nop, nop, "sw a4, 0(s10)"
  busy_round
  pkt nop, nop, nop, "sw a5, 0(s10)"
  pkt nop, nop, nop, "lw a0, 4(s9)"
  pkt nop, nop, nop, "lw a1, 8(s9)"
  pkt "and a0, a0, a1", nop, nop, "lw a2, 12(s9)"
  pkt "and a0, a0, a2", "addi s8, s8, -1"
  pkt nop, nop, nop, "bne a0, x0, primary_done"
  pkt nop, nop, nop, "bne s8, x0, primary_loop"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

primary_done:
  pkt nop, nop, nop, "jal x0, test_pass"

never_taken:
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"

# secondaries, s1 the context number. every packet that reads a link is
# full, so it splits around the primary
secondary_main:
  li32 t0, dkd_unexpected_trap
  pkt "slli a0, s1, 4", nop, nop, "csrw mtvec, t0"
  li32 s9, secondary_words
  li32 a7, next_jalr
  pkt "add s9, s9, a0", "addi s6, x0, 3", "accclr acc1"
  pkt "addi s10, x0, PASSES", "addi s2, x0, 0"
  pkt "addi s3, x0, 0", "addi s4, x0, 0"
  pkt "addi s5, x0, 0", "addi s7, x0, 0"
  pkt "addi s8, x0, 0", "addi s11, x0, 0"

secondary_loop:
  pkt "addi ra, x0, OLD", "addi t0, x0, OLD"
  pkt "addi x6, x0, OLD", nop, nop, "jal ra, func_a"
back_a:
  pkt "addi x6, x0, OLD", nop, nop, "jal t0, func_b"
back_b:
  pkt nop, nop, nop, "jal x6, next_jal"
next_jal:
  pkt "add s2, x6, s2", "sub s3, s3, x6", "mul a3, s6, x6", "sw x6, 8(s9)"
  pkt "add s4, s4, a3", "addi x6, x0, OLD", nop, "lw a4, 8(s9)"
  pkt "add s5, s5, a4", nop, nop, "jalr x6, 0(a7)"
next_jalr:
  pkt "sub s7, s7, x6", "add s8, x6, s8", "dmac acc1, x6, s6", "sw x6, 12(s9)"
  pkt nop, nop, nop, "lw a5, 12(s9)"
  pkt "add s11, s11, a5", "addi s10, s10, -1"
  pkt nop, nop, nop, "bne s10, x0, secondary_loop"

# group a: the ra call and the jal to the next packet
  li32 a0, back_a
  li32 a1, next_jal
  pkt "add a0, a0, a1"
  pkt "slli a0, a0, 3"
  pkt "sub a1, x0, a0", "slli a2, a0, 1"
  pkt "add a2, a2, a0"
  check_reg s2, a0
  check_reg s3, a1
  check_reg s4, a2
  check_reg s5, a0

# group b: the t0 call and the jalr to the next packet
  li32 a0, back_b
  li32 a1, next_jalr
  pkt "add a0, a0, a1"
  pkt "slli a0, a0, 3"
  pkt "sub a1, x0, a0", "slli a2, a0, 1"
  pkt "add a2, a2, a0", nop, "accr a3, acc1"
  check_reg s7, a1
  check_reg s8, a0
  check_reg a3, a2
  check_reg s11, a0

  li32 a0, DONE_BASE
  pkt "slli a1, s1, 2", "addi a2, x0, 1"
  pkt "add a0, a0, a1"
  pkt nop, nop, nop, "sw a2, 0(a0)"
secondary_idle:
  pkt nop, nop, nop, "jal x0, secondary_idle"

func_a:
  pkt "add s2, ra, s2", "sub s3, s3, ra", "mul a3, ra, s6", "sw ra, 0(s9)"
  pkt "add s4, s4, a3", nop, nop, "lw a4, 0(s9)"
  pkt "add s5, s5, a4", nop, nop, "jalr x0, 0(ra)"

func_b:
  pkt "sub s7, s7, t0", "add s8, t0, s8", "dmac acc1, s6, t0", "sw t0, 4(s9)"
  pkt nop, nop, nop, "lw a5, 4(s9)"
  pkt "add s11, s11, a5", nop, nop, "jalr x0, 0(t0)"

  test_end

  .data
  .balign 16
secondary_words:
  .space 16 * 4
