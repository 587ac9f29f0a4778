.include "dkd_test.inc"
.include "dkd_thread.inc"

.equ MPU_ALL, 0xFFFFFFE0 | 0xF

  test_begin

# a thread in U mode creates, joins and exits, and its child runs in U mode.
# Region 0 of the MPU opens the whole map to U mode in contexts 0 and 1, and
# where the MPU is not built those csr writes trap and are skipped
  .text
test_main:
  li32 t0, skip_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 t1, MPU_ALL
  pkt nop, nop, nop, "csrw 0x7D0, x0"
  pkt nop, nop, nop, "csrw 0x7E0, t1"

# an m-mode thread leaves its trap vector and regions in context 1
  li32 t0, setup
  pkt nop, nop, nop, "tcreate s1, t0, x0, 0"
  pkt nop, nop, nop, "tjoin s1"

  li32 t0, user_main
  pkt nop, nop, nop, "csrw mepc, t0"
  li32 t1, MSTATUS_MPP
  pkt nop, nop, nop, "csrc mstatus, t1"
  pkt nop, nop, nop, "mret"

user_main:
  li32 s0, shared
  li32 s1, user_child
  pkt "addi s2, x0, 0x123"
  pkt nop, nop, nop, "sw s2, 0(s0)"
  pkt nop, nop, nop, "sw x0, 8(s0)"
  pkt nop, nop, nop, "tcreate s3, s1, s0, 2"
  pkt nop, nop, nop, "beq s3, x0, user_fail"
  pkt nop, nop, nop, "tjoin s3"
  pkt nop, nop, nop, "tjoin x0"
  load_check t0, 4, s0, 0x124
  load_check t0, 8, s0, CAUSE_ILLEGAL
  pkt nop, nop, nop, "tjoin s3"
  pkt nop, nop, nop, "jal x0, test_pass"
user_fail:
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

# the child's csr read of tid is illegal in U mode, its trap is recorded
user_child:
  pkt nop, nop, nop, "lw t0, 0(a0)"
  pkt "addi t0, t0, 1"
  pkt nop, nop, nop, "csrr t1, tid"
  pkt nop, nop, nop, "sw t0, 4(a0)"
  pkt nop, nop, nop, "texit"

setup:
  li32 t0, skip_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 t1, MPU_ALL
  pkt nop, nop, nop, "csrw 0x7D0, x0"
  pkt nop, nop, nop, "csrw 0x7E0, t1"
  pkt nop, nop, nop, "texit"

# records the cause of an illegal packet and resumes after it, and fails
# on any other trap
skip_trap:
  pkt nop, nop, nop, "csrr t3, mcause"
  pkt "addi t4, x0, CAUSE_ILLEGAL"
  pkt nop, nop, nop, "bne t3, t4, unexpected"
  pkt "lui t4, %hi(shared)"
  pkt "addi t4, t4, %lo(shared)"
  pkt nop, nop, nop, "sw t3, 8(t4)"
  pkt nop, nop, nop, "csrr t3, mepc"
  pkt "addi t3, t3, 16"
  pkt nop, nop, nop, "csrw mepc, t3"
  pkt nop, nop, nop, "mret"
unexpected:
  pkt "addi t5, t3, 0x700", nop, nop, "jal x0, test_fail"

  test_end

  .data
  .balign 16
shared:
  .word 0, 0, 0, 0
