.include "dkd_test.inc"

  test_begin

# calls and returns are all predicted, the returns from the return stack, so
# a loop that calls a function which calls a leaf issues one packet per cycle
# once trained. a plain packet comes before each return and the two return
# addresses differ, so a return stack that moves on any other packet
# mispredicts. the loop is timed at two lengths and only the difference is
# checked
.equ SHORT_COUNT, 32
.equ LONG_COUNT, 96
.equ EXTRA_CYCLES, 7 * (LONG_COUNT - SHORT_COUNT)
.equ SLACK, 8

  .text
test_main:
  pkt "addi a2, x0, 0", "addi a3, x0, 0"
  pkt "addi a7, x0, 0"

# three runs train the predictor on the call, the return and the loop branch
  pkt "addi a1, x0, SHORT_COUNT", nop, nop, "jal s1, timed_loop"
  pkt "addi a1, x0, SHORT_COUNT", nop, nop, "jal s1, timed_loop"
  pkt "addi a1, x0, SHORT_COUNT", nop, nop, "jal s1, timed_loop"
  pkt "addi a1, x0, SHORT_COUNT", nop, nop, "jal s1, timed_loop"
  pkt "addi s2, a5, 0"
  pkt "addi a1, x0, LONG_COUNT", nop, nop, "jal s1, timed_loop"
  pkt "addi s3, a5, 0"
  pkt "sub s4, s3, s2"
  pkt "addi s4, s4, -EXTRA_CYCLES"
  pkt "sltiu a6, s4, SLACK + 1"
  check_eq a6, 1
  check_eq a2, 4 * SHORT_COUNT + LONG_COUNT
  check_eq a7, 4 * SHORT_COUNT + LONG_COUNT
  pkt nop, nop, nop, "jal x0, test_pass"

# a1 iterations, cycles in a5, returns through s1 so that the return stack
# holds only the calls of the loop
timed_loop:
  pkt nop, nop, nop, "csrr a0, mcycle"
timed_body:
  pkt "addi a1, a1, -1", nop, nop, "jal ra, middle"
  pkt "addi a3, a3, 3", nop, nop, "bne a1, x0, timed_body"
  pkt nop, nop, nop, "csrr a4, mcycle"
  pkt "sub a5, a4, a0", nop, nop, "jalr x0, 0(s1)"

middle:
  pkt nop, nop, nop, "jal t0, leaf"
  pkt "addi a2, a2, 1"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

leaf:
  pkt "addi a7, a7, 1"
  pkt nop, nop, nop, "jalr x0, 0(t0)"

  test_end
