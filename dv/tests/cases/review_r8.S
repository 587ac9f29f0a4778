.include "dkd_test.inc"
.include "dkd_thread.inc"

.equ ROUNDS, 8
.equ DEVICE_WORD, DKD_DEV_BASE + 0x500

  test_begin

# the creator's data is stored in the four packets before the create, and the
# child's results in the three packets before its exit, so each of them is
# still in its store buffer when the thread operation issues
  .text
test_main:
  li32 s0, shared
  li32 s1, child
  li32 s2, DEVICE_WORD
  pkt "addi s3, x0, ROUNDS", "addi a4, x0, 0x500"
  pkt "addi a0, x0, 0x11", "addi a1, x0, 0x22"
  pkt "addi a2, x0, 0x33", "addi a3, x0, 0x44"

round:
  pkt "slli a5, s3, 12", "addi a4, a4, 3"
  pkt "add a0, a0, a5", "add a1, a1, s3"
  pkt "xor a2, a2, a5", "sub a3, a3, s3"
  pkt nop, nop, nop, "sw a4, 0(s2)"
  pkt nop, nop, nop, "sw a0, 0(s0)"
  pkt nop, nop, nop, "sw a1, 4(s0)"
  pkt nop, nop, nop, "sw a2, 8(s0)"
  pkt nop, nop, nop, "sw a3, 12(s0)"
  pkt nop, nop, nop, "tcreate s4, s1, s0, 1"
  pkt nop, nop, nop, "tjoin s4"

# the child's sum and its complement, read at once after the join
  pkt nop, nop, nop, "lw a6, 16(s0)"
  pkt nop, nop, nop, "lw a7, 20(s0)"
  pkt nop, nop, nop, "lw s5, 24(s0)"
  pkt "add t0, a0, a1", "add t1, a2, a3"
  pkt "add t0, t0, t1"
  pkt "add t0, t0, a4"
  pkt "xori t1, t0, -1"
  check_reg a6, t0
  check_reg a7, t1
  check_reg s5, a4
  pkt nop, nop, nop, "beq s4, x0, no_thread"
  pkt "addi s3, s3, -1"
  pkt nop, nop, nop, "bne s3, x0, round"
  pkt nop, nop, nop, "jal x0, test_pass"

no_thread:
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

# the child reads what its creator stored, on both paths, at its first packets
child:
  pkt nop, nop, nop, "lw t0, 0(a0)"
  pkt nop, nop, nop, "lw t1, 4(a0)"
  pkt "lui a2, %hi(DEVICE_WORD)", nop, nop, "lw t2, 8(a0)"
  pkt "addi a2, a2, %lo(DEVICE_WORD)", nop, nop, "lw a1, 12(a0)"
  pkt nop, nop, nop, "lw a3, 0(a2)"
  pkt "add t0, t0, t1", "add t2, t2, a1"
  pkt "add t0, t0, t2"
  pkt "add t0, t0, a3"
  pkt "xori t1, t0, -1"
  pkt nop, nop, nop, "sw t0, 16(a0)"
  pkt nop, nop, nop, "sw t1, 20(a0)"
  pkt nop, nop, nop, "sw a3, 24(a0)"
  pkt nop, nop, nop, "texit"

  test_end

  .data
  .balign 16
shared:
  .space 32
