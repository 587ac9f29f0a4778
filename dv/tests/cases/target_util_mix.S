.include "dkd_test.inc"

  test_begin

.equ FIR_ITERATIONS, 500

# the testbench starts contexts 1, 2 and 3 at 0x100, 0x200 and 0x300
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, harq_main"
  .balign 256
  pkt nop, nop, nop, "jal x0, stats_main"
  .balign 256
  pkt nop, nop, nop, "jal x0, msg_main"

  .text
test_main:
  pkt nop, nop, nop, "jal x0, fir_main"

#include "target_util_fir.S"
#include "target_util_harq.S"
#include "target_util_stats.S"
#include "target_util_msg.S"

  test_end
