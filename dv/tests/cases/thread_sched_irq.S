.include "dkd_test.inc"

# three creators fill contexts 1 to 3, each creates a worker and joins it. The
# workers wait in the ready queue while the primary spins, so the joiners get
# the scheduler interrupt, and the handler exits to free the context.
# words of board, per creator c (1 to 3) at 16 * c: worker id, mcause seen,
# worker done, creator done

.equ MIE_SCHED, 0x10000
.equ CAUSE_SCHED, 0x80000050

  test_begin

  .text
test_main:
  use_trap_recorder
  li32 s0, board
  li32 s1, creator
  pkt "addi a1, x0, 1"
  pkt nop, nop, nop, "tcreate s2, s1, a1, 1"
  pkt "addi a1, x0, 2"
  pkt nop, nop, nop, "tcreate s3, s1, a1, 1"
  pkt "addi a1, x0, 3"
  pkt nop, nop, nop, "tcreate s4, s1, a1, 1"

# the primary keeps running until every worker is done
  pkt "addi s5, x0, 3"
wait_workers:
  pkt nop, nop, nop, "lw a2, 24(s0)"
  pkt nop, nop, nop, "lw a3, 40(s0)"
  pkt nop, nop, nop, "lw a4, 56(s0)"
  pkt "add a2, a2, a3"
  pkt "add a2, a2, a4"
  pkt nop, nop, nop, "bne a2, s5, wait_workers"
  pkt nop, nop, nop, "tjoin s2"
  pkt nop, nop, nop, "tjoin s3"
  pkt nop, nop, nop, "tjoin s4"

# at least one creator left its join through the scheduler interrupt
  pkt nop, nop, nop, "lw a2, 20(s0)"
  pkt nop, nop, nop, "lw a3, 36(s0)"
  pkt nop, nop, nop, "lw a4, 52(s0)"
  pkt "or a2, a2, a3"
  pkt "or a2, a2, a4"
  check_eq a2, CAUSE_SCHED
  li32 a6, DKD_SYS_BASE
  pkt nop, nop, nop, "lw a7, DKD_SR_RQ_COUNT(a6)"
  check_eq a7, 0
  pkt nop, nop, nop, "jal x0, test_pass"

creator:
  li32 t0, sched_handler
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 t0, MIE_SCHED
  pkt nop, nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "csrsi mstatus, 8"
  li32 s0, board
  pkt "slli t1, a0, 4"
  pkt "add s0, s0, t1"
  li32 t2, worker
  pkt nop, nop, nop, "tcreate s1, t2, s0, 2"
  pkt nop, nop, nop, "sw s1, 0(s0)"
  pkt nop, nop, nop, "tjoin s1"
  pkt "addi t3, x0, 1"
  pkt nop, nop, nop, "sw t3, 12(s0)"
  pkt nop, nop, nop, "texit"

# records the cause and gives up the context
sched_handler:
  pkt nop, nop, nop, "csrr t3, mcause"
  pkt nop, nop, nop, "sw t3, 4(s0)"
  pkt nop, nop, nop, "texit"

worker:
  pkt "addi t0, x0, 1"
  pkt nop, nop, nop, "sw t0, 8(a0)"
  pkt nop, nop, nop, "texit"

  trap_recorder
  test_end

  .data
  .balign 16
board:
  .space 16 * 4
