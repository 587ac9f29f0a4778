.include "dkd_test.inc"

  test_begin

.equ PASSES, 8
.equ OLD, -0x667

# set the link register to OLD, then call target, which returns to back
.macro call_case link, target, back
  pkt "addi \link, x0, OLD"
  pkt nop, nop, nop, "jal \link, \target"
\back:
.endm

# reg must equal factor times the address of label
.macro check_scaled reg, label, factor
  li32 a0, \label
  pkt "addi a1, x0, \factor"
  pkt nop, nop, "mul a0, a0, a1"
  check_reg \reg, a0
.endm

  .text
test_main:

# a call that is predicted from the second pass on, so the first packet of
# func issues in the cycle after the jump
  li32 x29, call_words
  pkt "addi x26, x0, PASSES", "addi x21, x0, 0"
  pkt "addi x20, x0, 0", "addi x7, x0, 0"
loop:
  pkt "addi x1, x0, OLD"
  pkt "addi x7, x7, 1"
  pkt "addi x7, x7, 1"
  pkt "addi x7, x7, 1"
  pkt "addi x7, x7, 1"
  pkt nop, nop, nop, "jal x1, func"
loop_back:
  pkt "addi x26, x26, -1"
  pkt nop, nop, nop, "blt x0, x26, loop"

  check_eq x7, 4 * PASSES
  check_eq x20, 0
  check_scaled x21, loop_back, PASSES
  li32 s0, call_words
  li32 s1, loop_back
  pkt "addi s2, x0, PASSES"
1:
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_reg a2, s1
  pkt "addi s0, s0, 4", "addi s2, s2, -1"
  pkt nop, nop, nop, "bne s2, x0, 1b"

# one reader of the link per call, in every operand of every position
  li32 s9, data_words
  li32 s11, back_branch
  pkt "addi s10, x0, PASSES", "addi s2, x0, 0", "accclr acc1"
  pkt "addi s3, x0, 0", "addi s4, x0, 0", "accclr acc2"
  pkt "addi s5, x0, 0", "addi s6, x0, 3"
  pkt "addi s7, x0, 0", "addi s8, x0, 0"
  pkt "addi a6, x0, 0"
position_loop:
  call_case ra, alu0_rs1, back_alu0_rs1
  call_case ra, alu0_rs2, back_alu0_rs2
  call_case t0, alu1_rs1, back_alu1_rs1
  call_case t0, alu1_rs2, back_alu1_rs2
  call_case x6, mul_rs1, back_mul_rs1
  call_case x6, mul_rs2, back_mul_rs2
  call_case ra, dmac_rs1, back_dmac_rs1
  call_case t0, dmac_rs2, back_dmac_rs2
  call_case x6, store_data, back_store_data
  call_case x6, branch_rs1, back_branch
  call_case ra, leaf_return, back_leaf_return
  pkt "addi s10, s10, -1"
  pkt nop, nop, nop, "bne s10, x0, position_loop"

  check_scaled s2, back_alu0_rs1, PASSES
  check_scaled s3, back_alu0_rs2, -PASSES
  check_scaled s4, back_alu1_rs1, PASSES
  check_scaled s5, back_alu1_rs2, -PASSES
  check_scaled s7, back_mul_rs1, 3 * PASSES
  check_scaled s8, back_mul_rs2, 3 * PASSES
  pkt nop, nop, "accr a4, acc1"
  check_scaled a4, back_dmac_rs1, 3 * PASSES
  pkt nop, nop, "accr a4, acc2"
  check_scaled a4, back_dmac_rs2, 3 * PASSES
  check_eq a6, PASSES
  li32 s0, data_words
  li32 s1, back_store_data
  pkt "addi s2, x0, PASSES"
2:
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_reg a2, s1
  pkt "addi s0, s0, 4", "addi s2, s2, -1"
  pkt nop, nop, nop, "bne s2, x0, 2b"

# the link as store and load base. the link is an i-tcm address, so both
# accesses fault with the link in mtval
  use_trap_recorder
  pkt "addi s10, x0, PASSES"
base_loop:
  call_case ra, store_base, back_store_base
  call_case t0, load_base, back_load_base
  pkt "addi s10, s10, -1"
  pkt nop, nop, nop, "bne s10, x0, base_loop"

  check_trap_count 2 * PASSES
.irp pass, 0, 1, 2, 3, 4, 5, 6, 7
  check_trap 2 * \pass + 1, CAUSE_STORE_FAULT, store_base, back_store_base
  check_trap 2 * \pass + 2, CAUSE_LOAD_FAULT, load_base, back_load_base + 8
.endr

  pkt nop, nop, nop, "jal x0, test_pass"

func:
  pkt "add x21, x21, x1", "xor x20, x20, x1", nop, "sw x1, 0(x29)"
  pkt "addi x29, x29, 4"
  pkt nop, nop, nop, "jalr x0, 0(x1)"

alu0_rs1:
  pkt "add s2, ra, s2", nop, nop, "jalr x0, 0(ra)"
alu0_rs2:
  pkt "sub s3, s3, ra"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
alu1_rs1:
  pkt nop, "add s4, t0, s4"
  pkt nop, nop, nop, "jalr x0, 0(t0)"
alu1_rs2:
  pkt nop, "sub s5, s5, t0", nop, "jalr x0, 0(t0)"
mul_rs1:
  pkt nop, nop, "mul a3, x6, s6"
  pkt "add s7, s7, a3", nop, nop, "jalr x0, 0(x6)"
mul_rs2:
  pkt nop, nop, "mul a3, s6, x6"
  pkt "add s8, s8, a3", nop, nop, "jalr x0, 0(x6)"
dmac_rs1:
  pkt nop, nop, "dmac acc1, ra, s6"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
dmac_rs2:
  pkt nop, nop, "dmac acc2, s6, t0"
  pkt nop, nop, nop, "jalr x0, 0(t0)"
store_data:
  pkt nop, nop, nop, "sw x6, 0(s9)"
  pkt "addi s9, s9, 4", nop, nop, "jalr x0, 0(x6)"
branch_rs1:
  pkt nop, nop, nop, "bne x6, s11, branch_bad"
  pkt nop, nop, nop, "jalr x0, 0(x6)"
branch_bad:
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
leaf_return:
  pkt "addi a6, a6, 1", nop, nop, "jalr x0, 0(ra)"
store_base:
  pkt nop, nop, nop, "sw s6, 0(ra)"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
load_base:
  pkt nop, nop, nop, "lw a5, 8(t0)"
  pkt nop, nop, nop, "jalr x0, 0(t0)"

  trap_recorder
  test_end

  .data
  .balign 16
call_words:
  .space 4 * PASSES
data_words:
  .space 4 * PASSES
