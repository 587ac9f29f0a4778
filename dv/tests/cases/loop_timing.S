.include "dkd_test.inc"

  test_begin

# a taken predicted branch costs no bubble, so the two-packet loop retires one
# packet per cycle in steady state. the loop is timed at two lengths and only
# the difference is checked, which cancels the entry, exit and csr costs
.equ SHORT_COUNT, 64
.equ LONG_COUNT, 128
.equ EXTRA_PACKETS, 2 * (LONG_COUNT - SHORT_COUNT)
.equ SLACK, 8

  .text
test_main:
  pkt "addi a2, x0, 0", "addi a3, x0, 0"

# three runs train the predictor on the entry and the loop branch
  pkt "addi a1, x0, SHORT_COUNT", nop, nop, "jal ra, timed_loop"
  pkt "addi a1, x0, SHORT_COUNT", nop, nop, "jal ra, timed_loop"
  pkt "addi a1, x0, SHORT_COUNT", nop, nop, "jal ra, timed_loop"
  pkt "addi a1, x0, SHORT_COUNT", nop, nop, "jal ra, timed_loop"
  pkt "addi s2, a5, 0"
  pkt "addi a1, x0, LONG_COUNT", nop, nop, "jal ra, timed_loop"
  pkt "addi s3, a5, 0"
  pkt "sub s4, s3, s2"
  pkt "addi s4, s4, -EXTRA_PACKETS"
  pkt "sltiu a6, s4, SLACK + 1"
  check_eq a6, 1
  check_eq a2, 4 * SHORT_COUNT + LONG_COUNT
  pkt nop, nop, nop, "jal x0, test_pass"

# a1 iterations, cycles in a5
timed_loop:
  pkt nop, nop, nop, "csrr a0, mcycle"
timed_body:
  pkt "addi a2, a2, 1", "addi a1, a1, -1"
  pkt "addi a3, a3, 3", nop, nop, "bne a1, x0, timed_body"
  pkt nop, nop, nop, "csrr a4, mcycle"
  pkt "sub a5, a4, a0", nop, nop, "jalr x0, 0(ra)"

  test_end
