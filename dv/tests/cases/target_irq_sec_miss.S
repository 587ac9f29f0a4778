.include "dkd_test.inc"

  test_begin

.equ MISS_PASSES, 150
.equ CFG_EDGE5_CTX3, 1 | DKD_INTC_EDGE | DKD_INTC_EN | (3 << DKD_INTC_TARGET_SHIFT)

# the testbench starts contexts 1, 2 and 3 at 0x100, 0x200 and 0x300 and
# pulses edge source 5 whenever context 3 sleeps. Contexts 0, 1 and 2 miss in
# both caches and read devices all the time, and the primary ends the test
# after MISS_PASSES passes
  .section .text.boot, "ax"
  .balign 256
  pkt "addi s5, x0, 0", nop, nop, "jal x0, miss_main"
  .balign 256
  pkt "addi s5, x0, 0", nop, nop, "jal x0, miss_main"
  .balign 256
  pkt nop, nop, nop, "jal x0, sleeper_main"

  .text
test_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  pkt "addi a0, x0, CFG_EDGE5_CTX3"
  pkt nop, nop, nop, "sw a0, 20(s0)"
  pkt "addi s5, x0, MISS_PASSES", nop, nop, "jal x0, miss_main"

# direct mode, so every entry lands on the one-operation packet at the handler
sleeper_main:
  li32 t0, sleeper_handler
  pkt "addi s0, x0, 0", nop, nop, "csrw mtvec, t0"
  li32 t0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
sleeper_wait:
  pkt nop, nop, nop, "wfi"
  pkt nop, nop, nop, "jal x0, sleeper_wait"

  .balign 64
sleeper_handler:
  pkt "addi s0, s0, 1"
  pkt nop, nop, nop, "mret"

#include "target_util_miss.S"

  test_end
