.include "dkd_test.inc"

  test_begin

# the testbench answers reads of the first line of the cacheable region with
# SLVERR, so an SC.W there misses, its refill fails and it reports failure
  .text
test_main:
  li32 s0, err_line
  li32 s2, good_line
  li32 s3, 0x600DF00D

  pkt "addi a1, x0, 7", "addi a2, x0, 9"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "sc.w a1, s3, (s0)"
  check_eq a1, 1
  pkt "addi t0, s0, 8"
  pkt nop, nop, nop, "sc.w a2, s3, (t0)"
  check_eq a2, 1

# an lr.w and sc.w pair on another line still succeeds
  pkt nop, nop, nop, "lr.w a0, (s2)"
  pkt nop, nop, nop, "sc.w a3, s3, (s2)"
  check_eq a3, 0
  pkt nop, nop, nop, "lw a4, 0(s2)"
  check_reg a4, s3
  pkt nop, nop, nop, "jal x0, test_pass"

  test_end

  .section .cached, "aw"
  .balign 64
err_line:
  .space 64
good_line:
  .word 0x11223344
  .space 60
