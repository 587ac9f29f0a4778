.include "dkd_test.inc"

# each thread stores its results in slot tid of results: a0 + 1, prio, mhartid
# and mstatus. Queued threads also append their identifier to start_log.

  test_begin

.set traps_seen, 0

  .text
test_main:
  use_trap_recorder
  li32 s0, results
  li32 s1, worker

# three workers start at once in contexts 1 to 3
  pkt "addi a1, x0, 100"
  pkt nop, nop, nop, "tcreate s2, s1, a1, 2"
  pkt "addi a1, x0, 200"
  pkt nop, nop, nop, "tcreate s3, s1, a1, 5"
  pkt "addi a1, x0, 300"
  pkt nop, nop, nop, "tcreate s4, s1, a1, 9"
  check_eq s2, 2
  check_eq s3, 3
  check_eq s4, 4

# a join returns once the worker has exited, and the worker's last stores are seen
  pkt nop, nop, nop, "tjoin s2"
  pkt nop, nop, nop, "tjoin s4"
  pkt nop, nop, nop, "tjoin s3"
  pkt nop, nop, nop, "lw a2, 32(s0)"
  check_eq a2, 101
  pkt nop, nop, nop, "lw a2, 36(s0)"
  check_eq a2, 2
  pkt nop, nop, nop, "lw a2, 40(s0)"
  check_eq a2, 1
  pkt nop, nop, nop, "lw a2, 44(s0)"
  check_eq a2, 0
  pkt nop, nop, nop, "lw a2, 48(s0)"
  check_eq a2, 201
  pkt nop, nop, nop, "lw a2, 52(s0)"
  check_eq a2, 5
  pkt nop, nop, nop, "lw a2, 56(s0)"
  check_eq a2, 2
  pkt nop, nop, nop, "lw a2, 64(s0)"
  check_eq a2, 301
  pkt nop, nop, nop, "lw a2, 68(s0)"
  check_eq a2, 9
  pkt nop, nop, nop, "lw a2, 72(s0)"
  check_eq a2, 3

# joins that complete at once: 0, own identifier, exited, never issued, out of range
  pkt nop, nop, nop, "tjoin x0"
  pkt nop, nop, nop, "csrr a3, tid"
  check_eq a3, 1
  pkt nop, nop, nop, "tjoin a3"
  pkt nop, nop, nop, "tjoin s2"
  pkt "addi a3, x0, 200"
  pkt nop, nop, nop, "tjoin a3"
  pkt "addi a3, x0, 0x102"
  pkt nop, nop, nop, "tjoin a3"

# a misaligned entry traps with mtval at the entry and makes no thread
  pkt "addi a4, s1, 4", "addi a5, x0, 77"
  pkt "addi a0, x0, 66"
misaligned_create:
  pkt "addi a0, x0, 78", nop, nop, "tcreate a5, a4, a1, 1"
  .set traps_seen, traps_seen + 1
  check_trap_count traps_seen
  check_trap traps_seen, CAUSE_INSN_MISALIGN, misaligned_create, worker + 4
  check_eq a5, 77
  check_eq a0, 66
  li32 a6, DKD_SYS_BASE
  pkt nop, nop, nop, "lw a7, DKD_SR_CTX_TID(a6)"
  check_eq a7, 0x00000001

# three spinners hold contexts 1 to 3, then sixteen threads fill the queue
  li32 s5, spinner
  li32 s6, queued
  pkt "addi a1, x0, 1"
  pkt nop, nop, nop, "tcreate s2, s5, a1, 0"
  pkt "addi a1, x0, 2"
  pkt nop, nop, nop, "tcreate s3, s5, a1, 0"
  pkt "addi a1, x0, 3"
  pkt nop, nop, nop, "tcreate s4, s5, a1, 0"
  check_eq s2, 5
  check_eq s3, 6
  check_eq s4, 7
  pkt nop, nop, nop, "tcreate a2, s6, x0, 1"
  pkt nop, nop, nop, "tcreate a2, s6, x0, 3"
  pkt nop, nop, nop, "tcreate a2, s6, x0, 3"
  pkt nop, nop, nop, "tcreate a2, s6, x0, 2"
  pkt nop, nop, nop, "tcreate a2, s6, x0, 15"
  check_eq a2, 12
  pkt "addi s7, x0, 11"
fill_queue:
  pkt "addi s7, s7, -1", nop, nop, "tcreate a2, s6, x0, 0"
  pkt nop, nop, nop, "bne s7, x0, fill_queue"
  check_eq a2, 23
  pkt nop, nop, nop, "lw a7, DKD_SR_RQ_COUNT(a6)"
  check_eq a7, 16
  pkt nop, nop, nop, "tcreate a2, s6, x0, 15"
  check_eq a2, 0
  pkt nop, nop, nop, "lw a7, DKD_SR_CTX_TID(a6)"
  check_eq a7, 0x07060501

# releasing spinner 5 lets the queue drain through context 1, one thread at a time
  li32 s8, spin_release
  pkt "addi a1, x0, 1"
  pkt nop, nop, nop, "sw a1, 4(s8)"
  pkt "addi a3, x0, 23"
  pkt nop, nop, nop, "tjoin a3"
  pkt nop, nop, nop, "lw a7, DKD_SR_RQ_COUNT(a6)"
  check_eq a7, 0
  li32 s9, start_log
  pkt nop, nop, nop, "lw a2, 0(s9)"
  check_eq a2, 16
  pkt nop, nop, nop, "lw a2, 4(s9)"
  check_eq a2, 12
  pkt nop, nop, nop, "lw a2, 8(s9)"
  check_eq a2, 9
  pkt nop, nop, nop, "lw a2, 12(s9)"
  check_eq a2, 10
  pkt nop, nop, nop, "lw a2, 16(s9)"
  check_eq a2, 11
  pkt nop, nop, nop, "lw a2, 20(s9)"
  check_eq a2, 8
  pkt nop, nop, nop, "lw a2, 24(s9)"
  check_eq a2, 13
  pkt nop, nop, nop, "lw a2, 64(s9)"
  check_eq a2, 23

# the other two spinners exit, and their contexts stay free
  pkt "addi a1, x0, 1"
  pkt nop, nop, nop, "sw a1, 8(s8)"
  pkt nop, nop, nop, "sw a1, 12(s8)"
  pkt nop, nop, nop, "tjoin s3"
  pkt nop, nop, nop, "tjoin s4"
  pkt nop, nop, nop, "lw a7, DKD_SR_CTX_TID(a6)"
  check_eq a7, 0x00000001
  pkt nop, nop, nop, "lw a7, DKD_SR_CTX_STATE(a6)"
  check_eq a7, 0x00000001
  pkt nop, nop, nop, "jal x0, test_pass"

worker:
  li32 t2, results
  pkt nop, nop, nop, "csrr t0, tid"
  pkt "slli t1, t0, 4"
  pkt "add t2, t2, t1", nop, nop, "csrr t3, prio"
  pkt "addi t4, a0, 1", nop, nop, "sw t3, 4(t2)"
  pkt nop, nop, nop, "csrr t3, mhartid"
  pkt nop, nop, nop, "sw t3, 8(t2)"
  pkt nop, nop, nop, "csrr t3, mstatus"
  pkt nop, nop, nop, "sw t3, 12(t2)"
  pkt nop, nop, nop, "sw t4, 0(t2)"
  pkt nop, nop, nop, "texit"

# spins until its word of spin_release is set
spinner:
  li32 t2, spin_release
  pkt "slli t1, a0, 2"
  pkt "add t2, t2, t1"
spin:
  pkt nop, nop, nop, "lw t0, 0(t2)"
  pkt nop, nop, nop, "beq t0, x0, spin"
  pkt nop, nop, nop, "texit"

# appends its identifier to start_log
queued:
  li32 t2, start_log
  pkt nop, nop, nop, "lw t0, 0(t2)"
  pkt "addi t0, t0, 1", nop, nop, "csrr t1, tid"
  pkt "slli t3, t0, 2", nop, nop, "sw t0, 0(t2)"
  pkt "add t3, t3, t2"
  pkt nop, nop, nop, "sw t1, 0(t3)"
  pkt nop, nop, nop, "texit"

  trap_recorder
  test_end

  .data
  .balign 16
results:
  .space 16 * 32
spin_release:
  .space 16
start_log:
  .space 4 * 20
