.include "dkd_test.inc"

  test_begin

  .text
test_main:
  li32 s0, 0x80000000
  li32 s1, 0x7FFFFFFF
  pkt "addi s2, x0, -1", "addi s3, x0, 1"

# every condition taken and not taken, a0 counts the taken ones
  pkt "addi a0, x0, 0"
  pkt nop, nop, nop, "beq s2, s2, 1f"
  pkt "addi a0, a0, 100"
1:
  pkt "addi a0, a0, 1", nop, nop, "beq s2, s3, 2f"
  pkt "addi a0, a0, 1", nop, nop, "bne s2, s3, 2f"
  pkt "addi a0, a0, 100"
2:
  pkt nop, nop, nop, "bne s3, s3, 3f"
  pkt "addi a0, a0, 1", nop, nop, "blt s0, s1, 3f"
  pkt "addi a0, a0, 100"
3:
  pkt nop, nop, nop, "blt s1, s0, 4f"
  pkt "addi a0, a0, 1", nop, nop, "bge s1, s0, 4f"
  pkt "addi a0, a0, 100"
4:
  pkt nop, nop, nop, "bge s0, s1, 5f"
  pkt "addi a0, a0, 1", nop, nop, "bltu s1, s0, 5f"
  pkt "addi a0, a0, 100"
5:
  pkt nop, nop, nop, "bltu s0, s1, 6f"
  pkt "addi a0, a0, 1", nop, nop, "bgeu s2, s0, 6f"
  pkt "addi a0, a0, 100"
6:
  pkt nop, nop, nop, "bgeu s3, s2, 7f"
  pkt "addi a0, a0, 1", nop, nop, "bge s2, s2, 7f"
  pkt "addi a0, a0, 100"
7:
  check_eq a0, 7

# a taken branch still commits the other operations of its packet
  pkt "addi a1, x0, 11", "addi a2, x0, 22", "mul a3, s3, s3", "beq x0, x0, 8f"
  pkt "addi a1, x0, 0", "addi a2, x0, 0"
8:
  check_eq a1, 11
  check_eq a2, 22
  check_eq a3, 1

# counted loop, the predictor learns it and mispredicts the exit
  pkt "addi a0, x0, 0", "addi a1, x0, 40"
loop_counted:
  pkt "addi a0, a0, 3", "addi a1, a1, -1"
  pkt nop, nop, nop, "bne a1, x0, loop_counted"
  check_eq a0, 120

# two-packet loop with the branch in the second packet and work in both
  pkt "addi a0, x0, 0", "addi a1, x0, 64", nop, nop
  pkt "addi a2, x0, 0"
loop_two:
  pkt "addi a0, a0, 1", "addi a1, a1, -1", "mul a3, a1, a1"
  pkt "addi a2, a2, 5", "xor a4, a2, a0", nop, "bne a1, x0, loop_two"
  check_eq a0, 64
  check_eq a2, 320
  check_eq a3, 1

# alternating taken pattern inside a loop
  pkt "addi a0, x0, 0", "addi a1, x0, 32"
loop_alternate:
  pkt "andi a2, a1, 1"
  pkt nop, nop, nop, "beq a2, x0, 9f"
  pkt "addi a0, a0, 7"
9:
  pkt "addi a1, a1, -1"
  pkt nop, nop, nop, "bne a1, x0, loop_alternate"
  check_eq a0, 112

# jal links the next packet, jalr returns through it
  pkt "addi a0, x0, 0"
  pkt nop, nop, nop, "jal ra, leaf_add"
call_return:
  li32 a5, call_return
  check_reg ra, a5
  check_eq a0, 0x1234

# nested calls deeper than the return stack
  pkt "addi a0, x0, 0", "addi a1, x0, 12"
  pkt nop, nop, nop, "jal ra, recurse"
  check_eq a0, 12

# indirect jump through a register and a computed target
  li32 a1, indirect_target
  pkt "addi a0, x0, 0", nop, nop, "jalr s4, 0(a1)"
indirect_return:
  pkt "addi a0, x0, 99"
indirect_target:
  check_eq a0, 0
  li32 a5, indirect_return
  check_reg s4, a5
  li32 a1, indirect_target2 - 32
  pkt nop, nop, nop, "jalr x0, 32(a1)"
  pkt "addi a0, x0, 99"
indirect_target2:
  check_eq a0, 0

# jal with rd other than ra and a backward target
  pkt nop, nop, nop, "jal x0, forward"
backward:
  pkt "addi a0, a0, 1", nop, nop, "jal x0, after_backward"
forward:
  pkt "addi a0, x0, 40", nop, nop, "jal t1, backward"
after_backward:
  check_eq a0, 41

# table of calls through jalr, the same call site returns to three places
  pkt "addi a0, x0, 0"
  li32 s5, leaf_add
  pkt nop, nop, nop, "jalr ra, 0(s5)"
  pkt nop, nop, nop, "jalr ra, 0(s5)"
  pkt nop, nop, nop, "jalr ra, 0(s5)"
  check_eq a0, 0x1234 * 3

  pkt nop, nop, nop, "jal x0, test_pass"

leaf_add:
  pkt "lui a2, 1"
  pkt "addi a2, a2, 0x234"
  pkt "add a0, a0, a2", nop, nop, "jalr x0, 0(ra)"

# a0 counts the depth, a1 the remaining levels, the stack holds ra
recurse:
  pkt "addi sp, sp, -16", "addi a1, a1, -1"
  pkt nop, nop, nop, "sw ra, 0(sp)"
  pkt "addi a0, a0, 1", nop, nop, "beq a1, x0, recurse_out"
  pkt nop, nop, nop, "jal ra, recurse"
recurse_out:
  pkt nop, nop, nop, "lw ra, 0(sp)"
  pkt "addi sp, sp, 16", nop, nop, "jalr x0, 0(ra)"

  test_end
