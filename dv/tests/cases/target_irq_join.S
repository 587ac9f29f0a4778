.include "dkd_test.inc"
.include "dkd_thread.inc"

  test_begin

.equ FIR_ITERATIONS, 700
.equ CFG_EDGE5_CTX3, 1 | DKD_INTC_EDGE | DKD_INTC_EN | (3 << DKD_INTC_TARGET_SHIFT)

# the primary creates the two busy kernels and the sleeper, which joins a
# thread that stays queued because no context ever frees. The testbench
# pulses edge source 5 whenever context 3 sleeps in that join
  .text
test_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  pkt "addi a0, x0, CFG_EDGE5_CTX3"
  pkt nop, nop, nop, "sw a0, 20(s0)"
  li32 t0, harq_main
  pkt nop, nop, nop, "tcreate t1, t0, x0, 0"
  li32 t0, stats_main
  pkt nop, nop, nop, "tcreate t1, t0, x0, 0"
  li32 t0, sleeper_main
  pkt nop, nop, nop, "tcreate t1, t0, x0, 0"
  pkt nop, nop, nop, "jal x0, fir_main"

# direct mode, and the handler returns to the join, which sleeps again
sleeper_main:
  li32 t0, sleeper_handler
  pkt "addi s0, x0, 0", nop, nop, "csrw mtvec, t0"
  li32 t0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
  li32 t0, never_started
  pkt nop, nop, nop, "tcreate s1, t0, x0, 0"
sleeper_wait:
  pkt nop, nop, nop, "tjoin s1"
  pkt nop, nop, nop, "jal x0, sleeper_wait"

  .balign 64
sleeper_handler:
  pkt "addi s0, s0, 1"
  pkt nop, nop, nop, "mret"

never_started:
  pkt nop, nop, nop, "texit"

#include "target_util_fir.S"
#include "target_util_harq.S"
#include "target_util_stats.S"

  test_end
