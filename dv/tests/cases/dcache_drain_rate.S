.include "dkd_test.inc"

  test_begin

# eight stores and a branch an iteration, all hitting in two warm lines, so
# the store buffer stays full and drains at the d-cache's rate. The testbench
# measures that rate from the drains of the longest pass
  .text
test_main:
  li32 s1, lines
  pkt nop, nop, nop, "lw a0, 0(s1)"
  pkt nop, nop, nop, "lw a0, 64(s1)"
  pkt nop, nop, nop, "fence"

# a short pass, then a pass of 384 stores
  pkt "addi s2, x0, 4"
  pkt nop, nop, nop, "jal ra, store_pass"
  pkt "addi s2, x0, 48"
  pkt nop, nop, nop, "jal ra, store_pass"

# the last iteration stored 1 in its first packet and 0 after it
  pkt nop, nop, nop, "lw a0, 0(s1)"
  check_eq a0, 1
  pkt nop, nop, nop, "lw a0, 124(s1)"
  check_eq a0, 0
  pkt nop, nop, nop, "jal x0, test_pass"

store_pass:
  pkt nop, nop, nop, "fence"
store_loop:
  pkt "addi s2, s2, -1", nop, nop, "sw s2, 0(s1)"
  pkt nop, nop, nop, "sw s2, 4(s1)"
  pkt nop, nop, nop, "sw s2, 8(s1)"
  pkt nop, nop, nop, "sw s2, 12(s1)"
  pkt nop, nop, nop, "sw s2, 64(s1)"
  pkt nop, nop, nop, "sw s2, 68(s1)"
  pkt nop, nop, nop, "sw s2, 72(s1)"
  pkt nop, nop, nop, "sw s2, 124(s1)"
  pkt nop, nop, nop, "bne s2, x0, store_loop"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

  test_end

  .section .cached, "aw"
  .balign 64
lines:
  .space 128
