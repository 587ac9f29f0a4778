.include "dkd_test.inc"

  test_begin

.equ FIR_OUT0, 0x000bfe50
.equ FIR_OUT1, 0x000e6f50

  .text
test_main:
  li32 s0, packet_data
  li32 a0, 0x11111111
  li32 a1, 0x22222222

# every operation reads the registers as they were before the packet
  pkt "add a0, a1, x0", "add a1, a0, x0"
  check_eq a0, 0x22222222
  check_eq a1, 0x11111111
  pkt "addi a0, a0, 1", "addi a2, a0, 0", "mul a3, a0, a0", "sw a0, 0(s0)"
  check_eq a0, 0x22222223
  check_eq a2, 0x22222222
  check_eq a3, 0x1D950C84
  pkt nop, nop, nop, "lw a4, 0(s0)"
  check_eq a4, 0x22222222

# a load in position 3 and a reader of its destination in position 0
  li32 a5, 0x0BADBEEF
  pkt "addi a6, a5, 0", nop, nop, "lw a5, 0(s0)"
  check_eq a6, 0x0BADBEEF
  check_eq a5, 0x22222222

# a branch reads the old value of a register written in its packet
  pkt "addi a0, x0, 3"
  pkt "addi a0, x0, 0", nop, nop, "beq a0, x0, branch_wrong"
  check_eq a0, 0
  pkt nop, nop, nop, "jal x0, branch_right"
branch_wrong:
  pkt "addi t5, x0, 0x7FE", nop, nop, "jal x0, test_fail"
branch_right:

# position 0 reads the link register that the jump in position 3 writes
  li32 ra, 0x12340000
  pkt "addi a7, ra, 0", nop, nop, "jal ra, link_next"
link_next:
  check_eq a7, 0x12340000
  li32 a2, link_next
  check_reg ra, a2

# a csr access sees the old value of a register written by position 0
  pkt "addi a0, x0, 5"
  pkt "addi a0, x0, 6", nop, nop, "csrrw a1, mscratch, a0"
  pkt nop, nop, nop, "csrr a2, mscratch"
  check_eq a2, 5

# the mac reads the old accumulator operands, auipc in position 1
  pkt "addi a0, x0, 3", "addi a1, x0, 4"
  pkt "addi a0, x0, 100", "addi a1, x0, 100", "dmul acc0, a0, a1"
  pkt nop, nop, "accr a2, acc0"
  check_eq a2, 12
auipc_packet:
  pkt "auipc a3, 0", "auipc a4, 0"
  li32 a2, auipc_packet
  check_reg a3, a2
  li32 a2, auipc_packet + 4
  check_reg a4, a2

# two operations that write x0 are legal
  pkt "addi x0, a0, 1", "addi x0, a1, 2"
  check_eq x0, 0

# two-output fir loop with operations in every position
  li32 s1, fir_samples
  li32 s2, fir_taps
  pkt "addi s3, x0, 8", nop, "accclr acc0"
  pkt nop, nop, "accclr acc1"
fir_loop:
  pkt "addi s3, s3, -1", "addi s1, s1, 4", nop, "lw a0, 0(s1)"
  pkt "addi s2, s2, 4", nop, nop, "lw a1, 0(s2)"
  pkt nop, nop, "dmac acc0, a0, a1", "lw a2, 0(s1)"
  pkt nop, nop, "dmac acc1, a2, a1", "bne s3, x0, fir_loop"
  pkt nop, nop, "accr a3, acc0"
  pkt nop, nop, "accr a4, acc1"
  check_eq a3, FIR_OUT0
  check_eq a4, FIR_OUT1

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end

  .data
  .balign 16
packet_data:
  .space 16
fir_samples:
  .half 1000, -2000, 3000, -4000, 5000, -6000, 7000, -8000
  .half 9000, -10000, 11000, -12000, 13000, -14000, 15000, -16000
  .half 17000, -18000
fir_taps:
  .half 3, -1, 4, -1, 5, -9, 2, -6, 5, -3, 5, -8, 9, -7, 9, -3
