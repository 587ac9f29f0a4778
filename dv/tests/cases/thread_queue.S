.include "dkd_test.inc"
.include "dkd_thread.inc"

  test_begin

# contexts 2 and 3 stay busy, so the sixteen queued threads run one at a
# time in context 1 in the order the queue releases them. The first of them
# starts in the same step in which context 1's exit wakes the joiner on
# context 3, with the queue full
  .text
test_main:
  li32 s0, shared
  li32 s1, ids
  li32 s2, priorities
  pkt "addi s11, x0, 1"

  li32 t0, first
  pkt nop, nop, nop, "tcreate s4, t0, s0, 0"
  li32 t0, holder
  pkt nop, nop, nop, "tcreate s5, t0, s0, 0"
  pkt nop, nop, nop, "sw s4, 8(s0)"
  li32 t0, joiner
  pkt nop, nop, nop, "tcreate s6, t0, s0, 0"
  wait_state 3, DKD_CTX_JOIN, 0x7E0

# fill the queue, each thread with its index as argument
  li32 s3, queued
  pkt "addi s7, x0, 0", "addi s8, x0, 16"
  pkt "addi s9, s2, 0", "addi s10, s1, 0"
fill:
  pkt nop, nop, nop, "lw t1, 0(s9)"
  pkt "addi t0, s7, 0"
  pkt nop, nop, nop, "beq t1, x0, prio0"
  pkt "addi t1, t1, -1"
  pkt nop, nop, nop, "beq t1, x0, prio1"
  pkt "addi t1, t1, -1"
  pkt nop, nop, nop, "beq t1, x0, prio2"
  pkt "addi t1, t1, -1"
  pkt nop, nop, nop, "beq t1, x0, prio3"
  pkt "addi t1, t1, -4"
  pkt nop, nop, nop, "beq t1, x0, prio7"
  pkt nop, nop, nop, "tcreate a0, s3, t0, 15"
  pkt nop, nop, nop, "jal x0, created"
prio0:
  pkt nop, nop, nop, "tcreate a0, s3, t0, 0"
  pkt nop, nop, nop, "jal x0, created"
prio1:
  pkt nop, nop, nop, "tcreate a0, s3, t0, 1"
  pkt nop, nop, nop, "jal x0, created"
prio2:
  pkt nop, nop, nop, "tcreate a0, s3, t0, 2"
  pkt nop, nop, nop, "jal x0, created"
prio3:
  pkt nop, nop, nop, "tcreate a0, s3, t0, 3"
  pkt nop, nop, nop, "jal x0, created"
prio7:
  pkt nop, nop, nop, "tcreate a0, s3, t0, 7"
created:
  pkt nop, nop, nop, "beq a0, x0, refused"
  pkt "addi s7, s7, 1", "addi s9, s9, 4", nop, "sw a0, 0(s10)"
  pkt "addi s10, s10, 4"
  pkt nop, nop, nop, "bne s7, s8, fill"

# one more is refused, and the queue holds sixteen
  pkt nop, nop, nop, "tcreate a0, s3, t0, 15"
  check_eq a0, 0
  li32 t1, DKD_SYS_BASE
  load_check t2, DKD_SR_RQ_COUNT, t1, 16
  pkt nop, nop, nop, "tcreate a0, s3, t0, 0"
  check_eq a0, 0

# exit with the joiner asleep and the queue full
  pkt nop, nop, nop, "sw s11, 0(s0)"
  pkt nop, nop, nop, "tjoin s4"
  li32 t0, 0x5EED0001
  wait_word t0, 12, s0, 0x7E5

# every queued thread ran, by priority and then by age
  pkt "addi t0, x0, 16"
  wait_word t0, 16, s0, 0x7E1
  li32 s3, expected_order
  li32 s4, order
  pkt "addi s7, x0, 0"
check_order:
  pkt nop, nop, nop, "lw t0, 0(s3)"
  pkt nop, nop, nop, "lw t1, 0(s4)"
  pkt "addi s7, s7, 1", "addi s3, s3, 4"
  pkt "addi s4, s4, 4"
  check_reg t0, t1
  pkt nop, nop, nop, "bne s7, s8, check_order"

# room again once the queue has drained, the thread starts in context 1
  li32 t1, DKD_SYS_BASE
  load_check t2, DKD_SR_RQ_COUNT, t1, 0
  li32 t0, holder
  pkt nop, nop, nop, "tcreate a0, t0, s0, 0"
  pkt nop, nop, nop, "beq a0, x0, refused"
  pkt nop, nop, nop, "sw s11, 4(s0)"
  pkt nop, nop, nop, "tjoin a0"
  pkt nop, nop, nop, "tjoin s5"
  pkt nop, nop, nop, "tjoin s6"
  pkt nop, nop, nop, "jal x0, test_pass"

refused:
  pkt "addi t5, x0, 0x7E2", nop, nop, "jal x0, test_fail"

# leaves its result in the packet before its exit
first:
  pkt "addi t0, x0, 1"
  wait_word t0, 0, a0, 0x7E3
  li32 t1, 0x5EED0001
  pkt nop, nop, nop, "sw t1, 20(a0)"
  pkt nop, nop, nop, "texit"

holder:
  pkt "addi t0, x0, 1"
  wait_word t0, 4, a0, 0x7E4
  pkt nop, nop, nop, "texit"

# copies the result of its target, then holds its context until the end
joiner:
  pkt nop, nop, nop, "lw t0, 8(a0)"
  pkt nop, nop, nop, "tjoin t0"
  pkt nop, nop, nop, "lw t1, 20(a0)"
  pkt nop, nop, nop, "sw t1, 12(a0)"
  pkt nop, nop, nop, "jal x0, holder"

# appends its index to the order list after checking how it was started
queued:
  li32 s0, shared
  li32 s1, ids
  li32 s2, priorities
  pkt "slli t0, a0, 2"
  pkt "add s1, s1, t0", "add s2, s2, t0"
  pkt nop, nop, nop, "lw t1, 0(s1)"
  pkt nop, nop, nop, "csrr t2, tid"
  pkt "addi t5, x0, 0x7F0", nop, nop, "bne t1, t2, queued_fail"
  pkt nop, nop, nop, "lw t1, 0(s2)"
  pkt nop, nop, nop, "csrr t2, prio"
  pkt "addi t5, x0, 0x7F1", nop, nop, "bne t1, t2, queued_fail"
  pkt nop, nop, nop, "csrr t2, mstatus"
  pkt "addi t5, x0, 0x7F2", nop, nop, "bne t2, x0, queued_fail"
  pkt nop, nop, nop, "csrr t2, level"
  pkt "addi t5, x0, 0x7F3", nop, nop, "bne t2, x0, queued_fail"
  pkt nop, nop, nop, "lw t1, 16(s0)"
  li32 t2, order
  pkt "slli t3, t1, 2", "addi t1, t1, 1"
  pkt "add t2, t2, t3"
  pkt nop, nop, nop, "sw a0, 0(t2)"
  pkt nop, nop, nop, "sw t1, 16(s0)"
  pkt nop, nop, nop, "texit"
queued_fail:
  pkt nop, nop, nop, "jal x0, test_fail"

  test_end

# go for the first thread, release of the holders, first's id, the joiner's
# copy, queued threads done, first's result
  .data
  .balign 16
shared:
  .word 0, 0, 0, 0, 0, 0, 0, 0
ids:
  .space 64
order:
  .space 64
priorities:
  .word 3, 7, 3, 0, 15, 7, 1, 15, 3, 0, 7, 2, 15, 1, 0, 7
expected_order:
  .word 4, 7, 12, 1, 5, 10, 15, 0, 2, 8, 11, 6, 13, 3, 9, 14
