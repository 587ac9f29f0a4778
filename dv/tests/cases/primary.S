.include "dkd_test.inc"

  test_begin

# the loop below, run once as the primary and once with the primary role
# named on a free context, which leaves every slot to context 0
.macro work_loop
  li32 s1, primary_data
  pkt "addi a0, x0, 5", "addi a1, x0, 0x234"
  pkt "addi a2, x0, 0", "addi a3, x0, 0"
  pkt "addi s2, x0, 15", "lui a4, 1"
  pkt "or a1, a1, a4"
.Lwork\@:
  pkt "addi a0, a0, 3", "xor a1, a1, a0", "mul a2, a0, a0", "sw a2, 0(s1)"
  pkt "addi s1, s1, 4", "add a3, a3, a2", nop, "bne s2, x0, .Lnext\@"
  pkt nop, nop, nop, "jal x0, .Ldone\@"
.Lnext\@:
  pkt "addi s2, s2, -1", nop, nop, "jal x0, .Lwork\@"
.Ldone\@:
  check_eq a0, 0x35
  check_eq a1, 0x1214
  check_eq a2, 0x9c4
  check_eq a3, 0x3b38
  li32 s1, primary_data
  pkt nop, nop, nop, "lw a5, 56(s1)"
  check_eq a5, 0x790
  pkt nop, nop, nop, "lw a5, 60(s1)"
  check_eq a5, 0x8a1
  li32 a0, 1000
  pkt "addi a1, x0, -7"
  pkt nop, nop, "div a2, a0, a1"
  pkt nop, nop, "rem a3, a0, a1"
  check_eq a2, 0xFFFFFF72
  check_eq a3, 6
.endm

  .text
test_main:
  li32 s0, DKD_SYS_BASE
  pkt nop, nop, nop, "csrr a0, primary"
  check_eq a0, 0
  work_loop

# the primary role moves to free context 1
  pkt "addi a1, x0, 1"
  pkt nop, nop, nop, "csrw primary, a1"
  pkt nop, nop, nop, "csrr a2, primary"
  check_eq a2, 1
  pkt nop, nop, nop, "lw a3, DKD_SR_PRIMARY(s0)"
  check_eq a3, 1
  work_loop

# context 3 through the system register, then back to 0
  pkt "addi a1, x0, 3"
  pkt nop, nop, nop, "sw a1, DKD_SR_PRIMARY(s0)"
  pkt nop, nop, nop, "lw a3, DKD_SR_PRIMARY(s0)"
  check_eq a3, 3
  pkt nop, nop, nop, "csrr a2, primary"
  check_eq a2, 3
  work_loop
  pkt nop, nop, nop, "sw x0, DKD_SR_PRIMARY(s0)"
  pkt nop, nop, nop, "lw a3, DKD_SR_PRIMARY(s0)"
  check_eq a3, 0
  work_loop

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end

  .data
  .balign 16
primary_data:
  .space 80
