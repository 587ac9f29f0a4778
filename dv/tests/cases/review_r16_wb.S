.include "dkd_test.inc"

  test_begin

.equ LINE, 0x80000000
.equ FLAG, DKD_DEV_BASE + 0x3100
.equ ROUNDS, 8

# a dirty line is cleaned, FENCE waits for the write-back's response, which the
# testbench holds back, and only then the device flag is written. The
# testbench checks at every flag write that the write-back was answered first
  .text
test_main:
  li32 s0, LINE
  li32 s1, FLAG
  pkt "addi s2, x0, 1", "addi s3, x0, ROUNDS + 1"

round:
  pkt nop, nop, nop, "sw s2, 0(s0)"
  pkt nop, nop, nop, "sw s2, 36(s0)"
  pkt nop, nop, nop, "dclean s0"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "sw s2, 0(s1)"
  pkt "addi s2, s2, 1"
  pkt nop, nop, nop, "bne s2, s3, round"

  pkt nop, nop, nop, "lw a0, 36(s0)"
  check_eq a0, ROUNDS
  pkt nop, nop, nop, "jal x0, test_pass"

  test_end
