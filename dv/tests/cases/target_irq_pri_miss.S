.include "dkd_test.inc"

  test_begin

# long enough for 24 interrupts even when each waits the testbench's 2000
# cycles for five read ids, whatever cycle the program starts in
.equ FIR_ITERATIONS, 3100
.equ CFG_EDGE5_CTX0, 1 | DKD_INTC_EDGE | DKD_INTC_EN

# the testbench starts contexts 1, 2 and 3 at 0x100, 0x200 and 0x300 and
# pulses edge source 5 while the primary runs its fir loop. The secondaries
# miss in both caches and read devices all the time
  .section .text.boot, "ax"
  .balign 256
  pkt "addi s5, x0, 0", nop, nop, "jal x0, miss_main"
  .balign 256
  pkt "addi s5, x0, 0", nop, nop, "jal x0, miss_main"
  .balign 256
  pkt "addi s5, x0, 0", nop, nop, "jal x0, miss_main"

# direct mode, so every entry lands on the one-operation packet at the handler
  .text
test_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  li32 t0, primary_handler
  pkt "addi a0, x0, CFG_EDGE5_CTX0", "addi gp, x0, 0", nop, "csrw mtvec, t0"
  pkt nop, nop, nop, "sw a0, 20(s0)"
  li32 t0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
  pkt nop, nop, nop, "jal x0, fir_main"

  .balign 64
primary_handler:
  pkt "addi gp, gp, 1"
  pkt nop, nop, nop, "mret"

#include "target_util_fir.S"
#include "target_util_miss.S"

  test_end
