.include "dkd_test.inc"

  test_begin

# a packet whose device load waits at wb commits with the sequence number that
# the trap unit holds for it, and that commit also keeps the divide and the
# alu result of the packet. the loop gives the packet every sequence number
.equ ROUNDS, 40

  .text
test_main:
  li32 s0, DKD_DEV_BASE + 0x300
  li32 s1, 0x13579BDF
  li32 a0, 1000003
  pkt "addi a1, x0, 7", "addi s2, x0, ROUNDS", nop, "sw s1, 0(s0)"
  pkt "addi s3, x0, 0", "addi s4, x0, 0"
wait_loop:
  pkt "addi s3, s3, 1", nop, "div a2, a0, a1", "lw a3, 0(s0)"
  pkt "add s4, s4, a2", "addi s2, s2, -1"
  pkt "xor a4, a3, s1", nop, nop, "bne s2, x0, wait_loop"
  check_eq a4, 0
  check_eq s3, ROUNDS
  check_eq s4, ROUNDS * 142857

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end
