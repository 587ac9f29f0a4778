.include "dkd_test.inc"

  test_begin

  .text
test_main:
# two warm-up passes, then passes of 64 and 320 iterations timed with mcycle
  pkt "addi s2, x0, 64"
  pkt nop, nop, nop, "jal ra, .Ltimed"
  pkt "addi s2, x0, 64"
  pkt nop, nop, nop, "jal ra, .Ltimed"
  pkt "addi s2, x0, 64"
  pkt nop, nop, nop, "jal ra, .Ltimed"
  pkt "addi s9, s8, 0"
  pkt "addi s2, x0, 320"
  pkt nop, nop, nop, "jal ra, .Ltimed"

# 256 more iterations of a two-packet loop at one packet a cycle cost
# exactly 512 more cycles, whatever the fixed cost of entry and exit
  check_eq s5, 512
  pkt "sub s10, s8, s9"
  check_eq s10, 512
  pkt nop, nop, nop, "jal x0, test_pass"

.Ltimed:
  pkt nop, nop, nop, "csrr s4, mcycle"
.Lloop:
  pkt "addi s2, s2, -1", "addi s5, s5, 1"
  pkt "xor s6, s6, s5", nop, nop, "bne s2, x0, .Lloop"
  pkt nop, nop, nop, "csrr s7, mcycle"
  pkt "sub s8, s7, s4"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

  test_end
