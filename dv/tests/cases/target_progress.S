.include "dkd_test.inc"

  test_begin

.equ ITERATIONS, 1200

# the testbench starts contexts 1, 2 and 3 at 0x100, 0x200 and 0x300
  .section .text.boot, "ax"
  .balign 256
  pkt "addi a0, x0, 12", nop, nop, "jal x0, contender"
  .balign 256
  pkt "addi a0, x0, 6", nop, nop, "jal x0, contender"
  .balign 256
  pkt "addi a0, x0, 0", nop, nop, "jal x0, contender"

# the primary leaves every slot kind free in some cycles and busy in others
  .text
test_main:
  pkt "addi s2, x0, ITERATIONS", "addi s3, x0, 0", "accclr acc0"
  pkt "addi s4, x0, 0", "addi s5, x0, 0", "accclr acc1"
  pkt "addi s6, x0, 0", "addi s7, x0, 0", "accclr acc2"
  pkt "addi s8, x0, 0", "addi s9, x0, 0", "accclr acc3"
  pkt "addi s10, x0, 0", "addi a0, x0, 3"
  pkt "addi a1, x0, 5"
primary_loop:
  pkt "addi s3, s3, 1", nop, "dmac acc0, a0, a1", nop
  pkt nop, "addi s4, s4, 1", nop, nop
  pkt "addi s5, s5, 1", "addi s6, s6, 1", "dmac acc1, a0, a1", nop
  pkt nop, nop, "dmac acc2, a0, a1", nop
  pkt "xor s7, s7, s3", nop, nop, nop
  pkt "addi s2, s2, -1", "addi s8, s8, 1", "dmac acc3, a0, a1", nop
  pkt nop, "or s9, s9, s4", nop, nop
  pkt "addi s10, s10, 1", nop, "dmac acc0, a0, a1", "bne s2, x0, primary_loop"
  pkt nop, nop, nop, "jal x0, test_pass"

# every packet holds one operation and no packet waits on another, so a
# contender is ready at every packet and only loses slots
contender:
  pkt nop, nop, nop, "csrw prio, a0"
  li32 s0, contender_data
  pkt "addi a1, x0, 7", "addi a2, x0, 9", "accclr acc0"
  pkt "addi a4, x0, 0", "addi a6, x0, 0", "accclr acc1"
  pkt "addi t0, x0, 0", "addi a0, x0, 0", "accclr acc2"
  pkt nop, nop, "accclr acc3"
contender_loop:
  pkt "addi a0, a0, 1"
  pkt nop, nop, "dmac acc0, a1, a2"
  pkt nop, nop, nop, "lw a3, 0(s0)"
  pkt "addi a4, a4, 1"
  pkt nop, nop, "dmac acc1, a1, a2"
  pkt nop, nop, nop, "lw a5, 4(s0)"
  pkt "addi a6, a6, 1"
  pkt nop, nop, "dmac acc2, a1, a2"
  pkt nop, nop, nop, "lw a7, 8(s0)"
  pkt "addi t0, t0, 1"
  pkt nop, nop, "dmac acc3, a1, a2"
  pkt nop, nop, nop, "jal x0, contender_loop"

  test_end

  .data
  .balign 16
contender_data:
  .word 0x11, 0x22, 0x33, 0x44
