.include "dkd_test.inc"

  test_begin

.equ PRIMARY_DEVICE, DKD_DEV_BASE + 0x7000
.equ SCRATCH_LINE, 0x80200000

# the testbench starts contexts 1, 2 and 3 at 0x100, 0x200 and 0x300, where
# they miss in both caches, dirty every line and read devices, while the
# primary writes and reads devices. It resets the complex in that traffic and
# boots context 0 at after_reset, the first packet of the cacheable region
  .section .text.boot, "ax"
  .balign 256
  pkt "addi s5, x0, 0", nop, nop, "jal x0, miss_main"
  .balign 256
  pkt "addi s5, x0, 0", nop, nop, "jal x0, miss_main"
  .balign 256
  pkt "addi s5, x0, 0", nop, nop, "jal x0, miss_main"

  .text
test_main:
  li32 s1, PRIMARY_DEVICE
  pkt "addi s2, x0, 0"
device_loop:
  pkt "addi s2, s2, 1", nop, nop, "sw s2, 0(s1)"
  pkt nop, nop, nop, "sw s2, 4(s1)"
  pkt nop, nop, nop, "sw s2, 8(s1)"
  pkt nop, nop, nop, "lw a0, 0(s1)"
  pkt nop, nop, nop, "jal x0, device_loop"

# after reset every register is 0, so the load of the first packet takes x0
# as its base, which reaches the top word of the cacheable region
  .section .cached, "ax"
  .balign 64
after_reset:
  pkt "lui t0, %hi(after_reset_tcm)", nop, nop, "lw a0, -16(x0)"
  pkt "addi t0, t0, %lo(after_reset_tcm)"
  pkt nop, nop, nop, "jalr x0, 0(t0)"

  .text
after_reset_tcm:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  check_eq a0, 0

# device, d-tcm and cacheable words written and read back
  li32 s1, PRIMARY_DEVICE + 0x100
  li32 s0, scratch
  li32 s3, SCRATCH_LINE
  li32 s2, 0x5EED1234
  pkt nop, nop, nop, "sw s2, 0(s1)"
  pkt nop, nop, nop, "lw a1, 0(s1)"
  check_reg a1, s2
  pkt nop, nop, nop, "sw s2, 0(s0)"
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_reg a2, s2
  pkt nop, nop, nop, "sw s2, 0(s3)"
  pkt nop, nop, nop, "lw a3, 0(s3)"
  check_reg a3, s2
  pkt nop, nop, nop, "lw a4, 4(s3)"
  check_eq a4, 0
  pkt nop, nop, nop, "jal x0, test_pass"

#include "target_util_miss.S"

  test_end

  .data
  .balign 16
scratch:
  .word 0
