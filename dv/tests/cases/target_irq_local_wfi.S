.include "dkd_test.inc"

  test_begin

.equ FIR_ITERATIONS, 700

# the testbench starts contexts 1, 2 and 3 at 0x100, 0x200 and 0x300, and
# holds the write response of the failing store so that the bus-error
# interrupt arrives while context 3 sleeps in WFI
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, harq_main"
  .balign 256
  pkt nop, nop, nop, "jal x0, stats_main"
  .balign 256
  pkt nop, nop, nop, "jal x0, local_main"

  .text
test_main:
  pkt nop, nop, nop, "jal x0, fir_main"

# a store into the error window, then WFI until the bus-error interrupt, whose
# handler returns to the packet after the WFI
local_main:
  li32 t0, local_handler
  pkt "addi s0, x0, 0", nop, nop, "csrw mtvec, t0"
  li32 s1, DKD_SYS_BASE
  li32 s2, DKD_TB_ERR_BASE + 0x20
  li32 t0, MIE_BUSERR
  pkt nop, nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
local_wait:
  pkt "addi s3, s0, 0", nop, nop, "sw s0, 0(s2)"
  pkt nop, nop, nop, "wfi"
  pkt "addi t5, x0, 0x7E0", nop, nop, "beq s3, s0, local_fail"
  pkt nop, nop, nop, "jal x0, local_wait"
local_fail:
  pkt nop, nop, nop, "jal x0, test_fail"

# clears the context's status bit and reads it back so that the request drops
  .balign 64
local_handler:
  pkt "addi s0, s0, 1", "addi t3, x0, 8"
  pkt nop, nop, nop, "sw t3, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "lw t4, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "mret"

#include "target_util_fir.S"
#include "target_util_harq.S"
#include "target_util_stats.S"

  test_end
