.include "dkd_test.inc"

  test_begin

# the testbench holds the write responses to the line, so the second clean
# must wait for the first write-back to be answered before it writes back
  .text
test_main:
  li32 s0, clean_line
  li32 s1, 0x600DF00D
  li32 s2, 0x0BADC0DE
  li32 s3, 0x5EC0DDA7

  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_eq a0, 0x11223344
  pkt nop, nop, nop, "sw s1, 0(s0)"
  pkt nop, nop, nop, "dclean s0"
  pkt nop, nop, nop, "sw s2, 0(s0)"
  pkt nop, nop, nop, "sw s3, 4(s0)"
  pkt nop, nop, nop, "dclean s0"
  pkt nop, nop, nop, "fence"

# the line is clean now, so dropping it leaves the second write-back in memory
  pkt nop, nop, nop, "dinval s0"
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_reg a0, s2
  pkt nop, nop, nop, "lw a1, 4(s0)"
  check_reg a1, s3

# the same through an eviction that meets an unanswered clean
  pkt nop, nop, nop, "sw s1, 0(s0)"
  pkt nop, nop, nop, "dclean s0"
  pkt nop, nop, nop, "sw s3, 0(s0)"
  li32 s4, 0x2000
  pkt "add t2, s0, s4", "addi t0, x0, 0"
  pkt "addi t1, x0, 4"
evict_loop:
  pkt "addi t0, t0, 1", nop, nop, "lw a2, 0(t2)"
  pkt "add t2, t2, s4", nop, nop, "bne t0, t1, evict_loop"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_reg a0, s3

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end

  .section .cached, "aw"
  .balign 64
clean_line:
  .word 0x11223344, 0x55667788
  .space 5 * 0x2000
