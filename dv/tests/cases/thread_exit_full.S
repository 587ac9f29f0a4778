.include "dkd_test.inc"
.include "dkd_thread.inc"

.equ EXIT_VALUE, 0xE4170002
.equ FIRST_QUEUED_ID, 5
.equ QUEUED, 17

# words of shared
.equ GO, 0
.equ RESULT, 4
.equ COPY, 8
.equ RELEASE, 12
.equ RUN, 16
.equ STARTED, 20
.equ TARGET_ID, 24

# queued thread with its index as argument, which must get the next identifier
.macro make_queued index, priority
  pkt "addi t0, x0, \index"
  pkt nop, nop, nop, "tcreate a0, s3, t0, \priority"
  check_eq a0, FIRST_QUEUED_ID + \index
  pkt nop, nop, nop, "sw a0, 4 * \index(s1)"
.endm

  test_begin

# the target on context 1, its joiner on context 2 and a holder on context 3,
# so every queued thread runs in context 1, one at a time
  .text
test_main:
  li32 s0, shared
  li32 s1, ids
  li32 s2, DKD_SYS_BASE
  li32 s3, queued
  pkt "addi s11, x0, 1"

  li32 t0, target
  pkt nop, nop, nop, "tcreate s4, t0, s0, 0"
  check_eq s4, 2
  pkt nop, nop, nop, "sw s4, TARGET_ID(s0)"
  li32 t0, joiner
  pkt nop, nop, nop, "tcreate s5, t0, s0, 0"
  check_eq s5, 3
  li32 t0, holder
  pkt nop, nop, nop, "tcreate s6, t0, s0, 0"
  check_eq s6, 4
  wait_state 2, DKD_CTX_JOIN, 0x7E0

# sixteen queued threads, the highest priority shared by four of them
  make_queued 0, 5
  make_queued 1, 15
  make_queued 2, 2
  make_queued 3, 15
  make_queued 4, 9
  make_queued 5, 0
  make_queued 6, 15
  make_queued 7, 9
  make_queued 8, 2
  make_queued 9, 5
  make_queued 10, 15
  make_queued 11, 0
  make_queued 12, 9
  make_queued 13, 2
  make_queued 14, 5
  make_queued 15, 7
  load_check t2, DKD_SR_RQ_COUNT, s2, 16
  pkt "addi t0, x0, 99"
  pkt nop, nop, nop, "tcreate a0, s3, t0, 15"
  check_eq a0, 0
  load_check t2, DKD_SR_RQ_COUNT, s2, 16
  wait_state 2, DKD_CTX_JOIN, 0x7E1

# exit with the joiner asleep and the queue full
  pkt nop, nop, nop, "sw s11, GO(s0)"
  li32 t0, EXIT_VALUE
  wait_word t0, COPY, s0, 0x7E2
  wait_word s11, STARTED, s0, 0x7E3
  load_check t2, DKD_SR_RQ_COUNT, s2, 15
  li32 s7, order
  pkt nop, nop, nop, "lw t0, 0(s7)"
  check_eq t0, 1

# the freed entry takes a create at the highest priority, which is still the
# youngest of its priority, and the queue refuses the next one
  make_queued 16, 15
  load_check t2, DKD_SR_RQ_COUNT, s2, 16
  pkt "addi t0, x0, 98"
  pkt nop, nop, nop, "tcreate a0, s3, t0, 0"
  check_eq a0, 0

# the queue drains through context 1 by priority, then by age
  pkt nop, nop, nop, "sw s11, RUN(s0)"
  pkt "addi t0, x0, QUEUED"
  wait_word t0, STARTED, s0, 0x7E4
  li32 s8, expected_order
  pkt "addi s9, x0, 0", "addi s10, x0, QUEUED"
check_order:
  pkt nop, nop, nop, "lw t0, 0(s7)"
  pkt nop, nop, nop, "lw t1, 0(s8)"
  pkt "addi s9, s9, 1", "addi s7, s7, 4"
  pkt "addi s8, s8, 4"
  check_reg t0, t1
  pkt nop, nop, nop, "bne s9, s10, check_order"
  wait_state 1, DKD_CTX_FREE, 0x7E5
  load_check t2, DKD_SR_RQ_COUNT, s2, 0

  pkt nop, nop, nop, "sw s11, RELEASE(s0)"
  pkt nop, nop, nop, "tjoin s5"
  pkt nop, nop, nop, "tjoin s6"
  pkt nop, nop, nop, "tjoin s4"
  pkt nop, nop, nop, "jal x0, test_pass"

# leaves its result in the packet before its exit
target:
  pkt "addi t0, x0, 1"
  wait_word t0, GO, a0, 0x7E6
  li32 t1, EXIT_VALUE
  pkt nop, nop, nop, "sw t1, RESULT(a0)"
  pkt nop, nop, nop, "texit"

# copies the target's result once awake, then holds its context like the holder
joiner:
  pkt nop, nop, nop, "lw t0, TARGET_ID(a0)"
  pkt nop, nop, nop, "tjoin t0"
  pkt nop, nop, nop, "lw t1, RESULT(a0)"
  pkt nop, nop, nop, "sw t1, COPY(a0)"
holder:
  pkt "addi t0, x0, 1"
  wait_word t0, RELEASE, a0, 0x7E7
  pkt nop, nop, nop, "texit"

# checks how it was started, appends its index to the order list and waits
# for the run word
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
  pkt nop, nop, nop, "csrr t2, mhartid"
  pkt "addi t2, t2, -1", "addi t5, x0, 0x7F3"
  pkt nop, nop, nop, "bne t2, x0, queued_fail"
  pkt nop, nop, nop, "lw t1, STARTED(s0)"
  li32 t2, order
  pkt "slli t3, t1, 2", "addi t1, t1, 1"
  pkt "add t2, t2, t3"
  pkt nop, nop, nop, "sw a0, 0(t2)"
  pkt nop, nop, nop, "sw t1, STARTED(s0)"
  pkt "addi t0, x0, 1"
  wait_word t0, RUN, s0, 0x7F4
  pkt nop, nop, nop, "texit"
queued_fail:
  pkt nop, nop, nop, "jal x0, test_fail"

  test_end

  .data
  .balign 16
shared:
  .word 0, 0, 0, 0, 0, 0, 0, 0
ids:
  .space 4 * QUEUED
order:
  .space 4 * QUEUED
priorities:
  .word 5, 15, 2, 15, 9, 0, 15, 9, 2, 5, 15, 0, 9, 2, 5, 7, 15
expected_order:
  .word 1, 3, 6, 10, 16, 4, 7, 12, 15, 0, 9, 14, 2, 8, 13, 5, 11
