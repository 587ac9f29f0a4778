.include "dkd_test.inc"
.include "dkd_thread.inc"

  test_begin

# the testbench answers accesses of victim_line with SLVERR once the store
# below has been written into the cache, so its write-back fails when the
# worker's misses in the same set evict it
  .text
test_main:
  li32 s0, victim_line
  li32 s1, worker
  li32 s9, DKD_SYS_BASE
  pkt "addi a1, x0, 0x5A"
  pkt nop, nop, nop, "sw a1, 8(s0)"
  pkt nop, nop, nop, "fence"

# the worker runs in context 1, and its misses evict the dirty line
  pkt "addi a1, x0, 0"
  pkt nop, nop, nop, "tcreate s4, s1, a1, 2"
  check_eq s4, 2
  pkt nop, nop, nop, "tjoin s4"
  spin 200

# the error is charged to context 1 with the line address
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s9)"
  check_eq a0, 2
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR_ADDR(s9)"
  check_eq a0, victim_line
  pkt "addi a1, x0, 2"
  pkt nop, nop, nop, "sw a1, DKD_SR_BUSERR(s9)"
  pkt nop, nop, nop, "jal x0, test_pass"

# eight more lines of the set fill it twice over
worker:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s0, victim_line
  pkt "lui t1, 2", "addi s2, x0, 8"
worker_loop:
  pkt "add s0, s0, t1"
  pkt "addi s2, s2, -1", nop, nop, "lw a2, 0(s0)"
  pkt nop, nop, nop, "bne s2, x0, worker_loop"
  pkt nop, nop, nop, "texit"

  test_end

  .section .cached, "aw"
  .balign 8192
victim_line:
  .space 8192 * 9
