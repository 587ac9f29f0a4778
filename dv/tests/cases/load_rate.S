.include "dkd_test.inc"

  test_begin

  .text
test_main:
  li32 s1, DKD_DTCM_BASE + 0x100
  pkt "addi t0, x0, 0x81", "addi t1, x0, -3"
  pkt nop, nop, nop, "sw t0, 0(s1)"
  pkt nop, nop, nop, "sw t1, 4(s1)"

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

# every three-packet iteration loads a byte and a halfword without sign
# extension from the d-tcm, so 256 more iterations cost exactly 768 more cycles
  pkt "sub s10, s8, s9"
  check_eq s10, 768
  check_eq t2, 0x81
  check_eq t3, 0xfffd
  pkt nop, nop, nop, "jal x0, test_pass"

.Ltimed:
  pkt nop, nop, nop, "csrr s4, mcycle"
.Lloop:
  pkt "addi s2, s2, -1", "add s5, s5, t2", nop, "lbu t2, 0(s1)"
  pkt "add s6, s6, t3", nop, nop, "lhu t3, 4(s1)"
  pkt "xor s3, s3, s5", nop, nop, "bne s2, x0, .Lloop"
  pkt nop, nop, nop, "csrr s7, mcycle"
  pkt "sub s8, s7, s4"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

  test_end
