.include "dkd_test.inc"

  test_begin

.equ PASSES, 8
.equ OLD, -0x667
.equ CHAIN, 16

# jump to the packet right after the jump, which reads the link at once
.macro jal_next link, target
  pkt "addi \link, x0, OLD"
  pkt nop, nop, nop, "jal \link, \target"
\target:
.endm

# the same through jalr, with the target address in base
.macro jalr_next link, base, target
  li32 \base, \target
  pkt "addi \link, x0, OLD"
  pkt nop, nop, nop, "jalr \link, 0(\base)"
\target:
.endm

# readers of the link: rs1 of slot 0, rs2 of slot 1, rs1 of the mac slot and
# the store data in the first form, the other operands in the second
.macro readers_a link
  pkt "add s2, \link, x0", "sub s3, x0, \link", "mul s4, \link, s6", "sw \link, 0(s9)"
  pkt nop, nop, nop, "lw s5, 0(s9)"
.endm
.macro readers_b link
  pkt "sub s2, x0, \link", "add s3, \link, x0", "dmul acc1, s6, \link"
  pkt nop, nop, "accr s4, acc1"
.endm

# the link as store base, which faults because the link is an i-tcm address
.macro readers_c link
  pkt nop, nop, nop, "sw s6, 0(\link)"
.endm

.macro check_a target
  li32 a0, \target
  check_reg s2, a0
  check_reg s5, a0
  pkt "sub a1, x0, a0", nop, "mul a2, a0, s6"
  check_reg s3, a1
  check_reg s4, a2
.endm
.macro check_b target
  li32 a0, \target
  check_reg s3, a0
  pkt "sub a1, x0, a0", nop, "mul a2, a0, s6"
  check_reg s2, a1
  check_reg s4, a2
.endm

  .text
test_main:
  use_trap_recorder
  li32 s9, next_words
  pkt "addi s6, x0, 3"

# first runs
  jal_next ra, jal_a_ra
  readers_a ra
  check_a jal_a_ra
  jal_next x6, jal_a_x6
  readers_a x6
  check_a jal_a_x6
  jal_next t0, jal_b_t0
  readers_b t0
  check_b jal_b_t0
  jal_next ra, jal_c_ra
  readers_c ra
  jalr_next x6, t0, jalr_a_x6
  readers_a x6
  check_a jalr_a_x6
  jalr_next ra, s8, jalr_b_ra
  readers_b ra
  check_b jalr_b_ra
  jalr_next t0, s8, jalr_c_t0
  readers_c t0
  check_trap_count 2
  check_trap 1, CAUSE_STORE_FAULT, jal_c_ra, jal_c_ra
  check_trap 2, CAUSE_STORE_FAULT, jalr_c_t0, jalr_c_t0

# the same in a loop, predicted from the second pass on
  li32 s8, loop_jalr
  pkt "addi s10, x0, PASSES", "addi s7, x0, 0", "accclr acc2"
  pkt "addi s11, x0, 0", "addi a6, x0, 0"
next_loop:
  pkt "addi x6, x0, OLD", "addi t0, x0, OLD"
  pkt nop, nop, nop, "jal x6, loop_jal"
loop_jal:
  pkt "add s7, x6, s7", "sub s11, s11, x6", "dmac acc2, x6, s6", "sw x6, 4(s9)"
  pkt nop, nop, nop, "lw a3, 4(s9)"
  pkt "add a6, a6, a3", nop, nop, "jalr t0, 0(s8)"
loop_jalr:
  pkt "add s7, s7, t0", "sub s11, s11, t0", "mul a4, s6, t0", "sw t0, 8(s9)"
  pkt "add a6, a6, a4", nop, "dmac acc2, s6, t0", "lw a3, 8(s9)"
  pkt "add a6, a6, a3", "addi s10, s10, -1"
  pkt nop, nop, nop, "bne s10, x0, next_loop"

  li32 a0, loop_jal
  li32 a1, loop_jalr
  pkt "add a2, a0, a1", "slli a3, a1, 2"
  pkt "slli a2, a2, 3", "add a3, a3, a0"
  pkt "sub a4, x0, a2", "slli a5, a3, 3"
  check_reg s7, a2
  check_reg s11, a4
  check_reg a6, a5
  pkt "slli a1, a2, 1"
  pkt "add a1, a1, a2"
  pkt nop, nop, "accr a3, acc2"
  check_reg a3, a1

# a chain of jumps to the next packet, each packet reading the link of the
# jump before it
  pkt "addi s2, x0, 0", "addi s3, x0, 0"
  pkt "addi x6, x0, OLD"
  pkt nop, nop, nop, "jal x6, chain"
chain:
.rept CHAIN
  pkt "add s2, s2, x6", "xor s3, s3, x6", nop, "jal x6, 3f"
3:
.endr
chain_end:
  li32 a0, chain
  pkt "slli a0, a0, 4"
  pkt "addi a0, a0, 16 * 16 * (CHAIN - 1) / 2"
  check_reg s2, a0
  li32 a1, chain_end
  check_reg x6, a1

  pkt nop, nop, nop, "jal x0, test_pass"

  trap_recorder
  test_end

  .data
  .balign 16
next_words:
  .space 16
