.include "dkd_test.inc"
.include "dkd_thread.inc"

  test_begin

.equ STEPS, 48

# The testbench answers every access of drop_line with SLVERR and the writes
# of flush_line and reset_line, so stores to the first are dropped and the
# write-backs of the other two fail. Context 1 flushes both lines and is
# charged with their errors.
#
# In each pass context 1 first flushes reset_line, so that the last report
# before the meeting is a write-back error and the round robin of the reports
# favours the drop. It then flushes flush_line while the primary stores to
# drop_line after a sled of k empty packets, k = 0 to STEPS - 1, so that one
# pass in the sweep brings the drop and the write-back error in one cycle.
  .text
test_main:
  li32 s0, drop_line
  li32 s1, flush_line
  li32 s2, reset_line
  li32 s3, flush_thread
  li32 s6, sled_end
  li32 s9, DKD_SYS_BASE
  pkt "addi s5, x0, 0"

sweep:
  pkt "addi a1, s5, 0x100"
  pkt nop, nop, nop, "sw a1, 8(s1)"
  pkt nop, nop, nop, "sw a1, 8(s2)"
  pkt nop, nop, nop, "fence"
  pkt "addi a0, s2, 0"
  pkt nop, nop, nop, "tcreate s4, s3, a0, 2"
  pkt nop, nop, nop, "tjoin s4"
  pkt "slli t0, s5, 4", "addi a0, s1, 0"
  pkt "sub t0, s6, t0"
  pkt nop, nop, nop, "tcreate s4, s3, a0, 2"
  pkt nop, nop, nop, "jalr x0, 0(t0)"
sled:
  .rept STEPS
  pkt_nop
  .endr
sled_end:
  pkt nop, nop, nop, "sw a1, 4(s0)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "tjoin s4"
  pkt "addi s5, s5, 1", "addi t1, x0, STEPS"
  pkt nop, nop, nop, "bne s5, t1, sweep"

# both contexts have their bit once every report is in
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s9)"
  check_eq a0, 3
  pkt "addi a1, x0, 3"
  pkt nop, nop, nop, "sw a1, DKD_SR_BUSERR(s9)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s9)"
  check_eq a0, 0
  pkt nop, nop, nop, "jal x0, test_pass"

# a0 is the line. The spin delays the flush, so that the primary's store
# passes the write-back error within the sweep
flush_thread:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  spin 10
  pkt nop, nop, nop, "dflush a0"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "texit"

  test_end

  .section .cached, "aw"
  .balign 64
drop_line:
  .space 64
flush_line:
  .space 64
reset_line:
  .space 64
