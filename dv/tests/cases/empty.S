.include "dkd_test.inc"

  test_begin

# packets whose four positions all hold the canonical nop, between and around
# ordinary packets and a taken branch
  .text
test_main:
  pkt "addi a0, x0, 1"
  pkt_nop
  pkt "addi a0, a0, 1"
  pkt_nop
  pkt_nop
  pkt nop, nop, nop, "jal x0, after_jump"
  pkt "addi a0, x0, 0"
after_jump:
  pkt_nop
  pkt "addi a0, a0, 1"
  check_eq a0, 3

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end
