.include "dkd_test.inc"

  test_begin

.equ ROUNDS, 60
.equ LINES, 6

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

# both contexts dirty lines of their own and clean or flush them at once, while
# the bus adds latency to every write response, so that a clean of a dirty line
# finds the write-back path busy and must ask again
test_main:
  li32 s0, lines0
  pkt "addi t0, x0, 0", "addi t1, x0, ROUNDS"
round0:
  pkt "addi t0, t0, 1", "addi t2, s0, 0"
  pkt "addi t3, x0, LINES"
line0:
  pkt "addi t3, t3, -1", nop, nop, "sw t0, 0(t2)"
  pkt nop, nop, nop, "dclean t2"
  pkt "addi t2, t2, 64", nop, nop, "bne t3, x0, line0"
  pkt nop, nop, nop, "bne t0, t1, round0"

# every line holds the last round's count
  pkt "addi t2, s0, 0", "addi t3, x0, LINES"
check0:
  pkt "addi t3, t3, -1", nop, nop, "lw a0, 0(t2)"
  check_reg a0, t1
  pkt "addi t2, t2, 64", nop, nop, "bne t3, x0, check0"
  pkt nop, nop, nop, "jal x0, test_pass"

ctx1_main:
  li32 s0, lines1
  pkt "addi t0, x0, 0", "addi t1, x0, ROUNDS"
round1:
  pkt "addi t0, t0, 1", "addi t2, s0, 0"
  pkt "addi t3, x0, LINES"
line1:
  pkt "addi t3, t3, -1", nop, nop, "sw t0, 4(t2)"
  pkt nop, nop, nop, "dflush t2"
  pkt "addi t2, t2, 64", nop, nop, "bne t3, x0, line1"
  pkt nop, nop, nop, "bne t0, t1, round1"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

  test_end

  .section .cached, "aw"
  .balign 64
lines0:
  .space 64 * LINES
lines1:
  .space 64 * LINES
