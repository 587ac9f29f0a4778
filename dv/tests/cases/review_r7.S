.include "dkd_test.inc"
.include "dkd_thread.inc"

.equ WORKER_BASE, 0x100

  test_begin

# three secondaries each create a worker and join it while the primary runs,
# so every worker waits in the queue and no context would ever free without
# the scheduler local interrupt. A joiner that takes it records its cause
# and exits, which lets a worker start
  .text
test_main:
  li32 s0, table
  li32 s1, spawner
  pkt "addi s5, x0, 1", "addi s6, x0, 3"
  pkt "addi a0, s0, 0", "addi a1, s0, 32"
  pkt "addi a2, s0, 64"
  pkt nop, nop, nop, "tcreate s7, s1, a0, 4"
  pkt nop, nop, nop, "tcreate s8, s1, a1, 4"
  pkt nop, nop, nop, "tcreate s9, s1, a2, 4"
  pkt nop, nop, nop, "sw s5, 96(s0)"

# the primary keeps running, and joins a worker only once it has stored its
# result, so that it never sleeps on a queued thread itself
  pkt "addi s2, x0, 0", "addi s3, s0, 0"
collect:
  pkt "lui tp, %hi(DKD_POLLS)", "addi t5, x0, 0x7E0"
wait_worker:
  pkt "addi tp, tp, -1"
  pkt nop, nop, nop, "lw t1, 8(s3)"
  pkt nop, nop, nop, "beq tp, x0, collect_fail"
  pkt nop, nop, nop, "beq t1, x0, wait_worker"

# join the worker and check its result, argument times three plus one
  pkt nop, nop, nop, "lw s4, 0(s3)"
  pkt nop, nop, nop, "tjoin s4"
  pkt nop, nop, nop, "lw t0, 4(s3)"
  pkt nop, nop, nop, "lw t1, 8(s3)"
  pkt "slli t2, t0, 1"
  pkt "add t2, t2, t0"
  pkt "addi t2, t2, 1"
  check_reg t1, t2
  pkt "addi s2, s2, 1", "addi s3, s3, 32"
  pkt nop, nop, nop, "bne s2, s6, collect"

# every spawner exited, by the interrupt or after its join, and at least one
# took the interrupt
  pkt nop, nop, nop, "tjoin s7"
  pkt nop, nop, nop, "tjoin s8"
  pkt nop, nop, nop, "tjoin s9"
  pkt "addi s2, x0, 0", "addi s3, s0, 0"
  pkt "addi s4, x0, 0"
outcome:
  pkt nop, nop, nop, "lw t0, 12(s3)"
  pkt nop, nop, nop, "lw t1, 16(s3)"
  pkt nop, nop, nop, "beq t0, s5, joined"
  check_eq t0, 2
  check_eq t1, 0x80000000 | IRQ_CODE_SCHED
  pkt "addi s4, s4, 1"
joined:
  pkt "addi s2, s2, 1", "addi s3, s3, 32"
  pkt nop, nop, nop, "bne s2, s6, outcome"
  pkt nop, nop, nop, "beq s4, x0, no_interrupt"
  pkt nop, nop, nop, "jal x0, test_pass"

no_interrupt:
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"
collect_fail:
  pkt nop, nop, nop, "jal x0, test_fail"

# a0 points at the spawner's row: worker id, argument, result, outcome, cause
spawner:
  li32 t0, spawner_sched
  pkt "lui t1, %hi(MIE_SCHED)", nop, nop, "csrw mtvec, t0"
  pkt nop, nop, nop, "csrw mie, t1"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
  pkt "addi s1, x0, 1", "addi s0, a0, 0"
  li32 s2, table + 96
  wait_word s1, 0, s2, 0x7E2
  pkt nop, nop, nop, "csrr s3, mhartid"
  pkt "addi s4, s3, WORKER_BASE"
  pkt nop, nop, nop, "sw s4, 4(s0)"
  li32 s5, worker
  pkt nop, nop, nop, "tcreate s6, s5, s0, 3"
  pkt nop, nop, nop, "sw s6, 0(s0)"
  pkt nop, nop, nop, "tjoin s6"
  pkt nop, nop, nop, "sw s1, 12(s0)"
  pkt nop, nop, nop, "texit"

# the scheduler local interrupt frees the context
spawner_sched:
  pkt nop, nop, nop, "csrr t0, mcause"
  pkt "addi t1, x0, 2", nop, nop, "sw t0, 16(s0)"
  pkt nop, nop, nop, "sw t1, 12(s0)"
  pkt nop, nop, nop, "texit"

worker:
  pkt nop, nop, nop, "lw t0, 4(a0)"
  pkt "slli t1, t0, 1"
  pkt "add t1, t1, t0"
  pkt "addi t1, t1, 1"
  pkt nop, nop, nop, "sw t1, 8(a0)"
  pkt nop, nop, nop, "texit"

  test_end

# three rows of 32 bytes, then the go word
  .data
  .balign 16
table:
  .space 100
