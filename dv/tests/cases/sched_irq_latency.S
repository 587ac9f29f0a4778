.include "dkd_test.inc"
.include "dkd_thread.inc"

.equ ROUNDS, 8
.equ CAUSE_SCHED, CAUSE_IRQ + IRQ_CODE_SCHED

# the board holds the go word, then a row per creator c (1 to 3) at 16 * c with
# the worker id, the scheduler interrupts taken, worker done and a join that
# returned
.equ GO, 0
.equ ROW_WORKER, 0
.equ ROW_TAKEN, 4
.equ ROW_DONE, 8
.equ ROW_JOINED, 12

  test_begin

# three creators hold contexts 1 to 3 and join workers that stay queued, so
# while the primary runs its loop every round of joins meets the scheduler
# interrupt. A creator returns to its join ROUNDS - 1 times and then exits
  .text
test_main:
  li32 s0, board
  li32 s1, creator
  pkt "addi s11, x0, 1"
  pkt "addi a1, x0, 1"
  pkt nop, nop, nop, "tcreate s2, s1, a1, 1"
  pkt "addi a1, x0, 2"
  pkt nop, nop, nop, "tcreate s3, s1, a1, 1"
  pkt "addi a1, x0, 3"
  pkt nop, nop, nop, "tcreate s4, s1, a1, 1"
  pkt nop, nop, nop, "sw s11, GO(s0)"

# slot 2 busy every cycle and slot 3 every other one until every worker is done
  pkt "addi s5, x0, 3", "addi s6, x0, 1"
  pkt "addi s7, x0, 2", "addi s8, x0, 3"
  pkt "addi s9, x0, 4", nop, "accclr acc0"
  pkt nop, nop, "accclr acc1"
wait_workers:
  pkt "addi s6, s6, 1", nop, "dmac acc0, s6, s7", "lw a2, 16 + ROW_DONE(s0)"
  pkt "xor s7, s7, s6", nop, "dmac acc1, s7, s8", nop
  pkt "addi s8, s8, 3", nop, "dmac acc0, s8, s9", "lw a3, 32 + ROW_DONE(s0)"
  pkt "add s9, s9, s6", nop, "dmac acc1, s9, s6", nop
  pkt "add a2, a2, a3", nop, "dmac acc0, s6, s8", "lw a4, 48 + ROW_DONE(s0)"
  pkt "xor s7, s7, s9", nop, "dmac acc1, s7, s9", nop
  pkt "add a2, a2, a4", nop, "dmac acc0, s8, s7", nop
  pkt nop, nop, "dmac acc1, s9, s8", "bne a2, s5, wait_workers"

# every creator took ROUNDS interrupts and left through its handler
  pkt nop, nop, nop, "tjoin s2"
  pkt nop, nop, nop, "tjoin s3"
  pkt nop, nop, nop, "tjoin s4"
  pkt "addi s1, s0, 16", "addi s2, x0, 3"
check_rows:
  load_check t0, ROW_TAKEN, s1, ROUNDS
  load_check t0, ROW_JOINED, s1, 0
  pkt nop, nop, nop, "lw t1, ROW_WORKER(s1)"
  pkt nop, nop, nop, "tjoin t1"
  pkt "addi s1, s1, 16", "addi s2, s2, -1"
  pkt nop, nop, nop, "bne s2, x0, check_rows"
  li32 t1, DKD_SYS_BASE
  load_check t2, DKD_SR_RQ_COUNT, t1, 0
  pkt nop, nop, nop, "jal x0, test_pass"

creator:
  li32 t0, sched_handler
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 t0, MIE_SCHED
  pkt nop, nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
  li32 s4, board
  pkt "slli t1, a0, 4", "addi s5, x0, 0"
  pkt "add s0, s4, t1", "addi t0, x0, 1"
  wait_word t0, GO, s4, 0x7E0
  li32 t2, worker
  pkt nop, nop, nop, "tcreate s1, t2, s0, 2"
  pkt nop, nop, nop, "sw s1, ROW_WORKER(s0)"
creator_join:
  pkt nop, nop, nop, "tjoin s1"
  pkt "addi t3, x0, 1"
  pkt nop, nop, nop, "sw t3, ROW_JOINED(s0)"
  pkt nop, nop, nop, "texit"

# counts the entry and returns to the join, or exits after the last round
  .balign 64
sched_handler:
  pkt "addi s5, s5, 1", nop, nop, "csrr t3, mcause"
  pkt nop, nop, nop, "sw s5, ROW_TAKEN(s0)"
  check_eq t3, CAUSE_SCHED
  pkt "addi t4, x0, ROUNDS"
  pkt nop, nop, nop, "beq s5, t4, creator_exit"
  pkt nop, nop, nop, "mret"
creator_exit:
  pkt nop, nop, nop, "texit"

worker:
  pkt "addi t0, x0, 1"
  pkt nop, nop, nop, "sw t0, ROW_DONE(a0)"
  pkt nop, nop, nop, "texit"

  test_end

  .data
  .balign 16
board:
  .space 16 * 4
