.include "dkd_test.inc"

  test_begin

.equ ROUNDS, 400

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

# context 0 flushes a line that context 1 keeps loading, so most flushes meet
# the refill of that line in flight and must wait for it
test_main:
  li32 s0, busy_line
  pkt "addi t0, x0, 0", "addi t1, x0, ROUNDS"
flush_loop:
  pkt "addi t0, t0, 1", nop, nop, "dflush s0"
  pkt nop, nop, nop, "bne t0, t1, flush_loop"
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_eq a0, 0x11223344
  pkt nop, nop, nop, "jal x0, test_pass"

ctx1_main:
  li32 s0, busy_line
  li32 s1, 0x11223344
  pkt "addi t0, x0, 0", "addi t1, x0, ROUNDS"
load_loop:
  pkt "addi t0, t0, 1", nop, nop, "lw a0, 0(s0)"
  pkt "addi t5, x0, 0x7E1", nop, nop, "bne a0, s1, test_fail"
  pkt nop, nop, nop, "bne t0, t1, load_loop"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

  test_end

  .section .cached, "aw"
  .balign 64
busy_line:
  .word 0x11223344, 0x55667788
