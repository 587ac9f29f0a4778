.include "dkd_test.inc"

# go and done words of the hand-over, in device memory because the reference
# model orders device accesses by what the bus saw
.equ MAILBOX, DKD_DEV_BASE + 0x100
.equ SCRATCH0, 0xA0A0A0A0
.equ SCRATCH1, 0x51515151

  .section .text.boot, "ax"
  .globl _start
_start:
  pkt nop, nop, nop, "jal x0, primary_main"
  pkt nop, nop, nop, "jal x0, worker_main"

unexpected_trap:
  pkt nop, nop, nop, "csrr t5, mcause"
  pkt "addi t5, t5, 0x700"
  pkt nop, nop, nop, "jal x0, test_fail"

  .text

primary_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 t0, SCRATCH0
  pkt "addi t1, x0, 5", nop, nop, "csrw mscratch, t0"
  pkt "addi t2, x0, 0x21", nop, nop, "csrw prio, t1"
  pkt nop, nop, nop, "csrw level, t2"
  li32 s0, MAILBOX
  pkt "addi t0, x0, 1"
  pkt nop, nop, nop, "sw t0, 0(s0)"
primary_wait:
  pkt nop, nop, nop, "lw t0, 4(s0)"
  pkt nop, nop, nop, "beq t0, x0, primary_wait"
  check_eq t0, 1

# context 1 left the copies of context 0 alone
  pkt nop, nop, nop, "csrr a0, mscratch"
  check_eq a0, SCRATCH0
  pkt nop, nop, nop, "csrr a0, prio"
  check_eq a0, 5
  pkt nop, nop, nop, "csrr a0, level"
  check_eq a0, 0x21
  pkt nop, nop, nop, "csrr a0, mhartid"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, mtvec"
  check_eq a0, unexpected_trap
  pkt nop, nop, nop, "csrw level, x0"
  pkt nop, nop, nop, "jal x0, test_pass"

worker_main:
  pkt nop, nop, nop, "csrr s1, mtvec"
  li32 t0, worker_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s0, MAILBOX
worker_wait:
  pkt nop, nop, nop, "lw t0, 0(s0)"
  pkt nop, nop, nop, "beq t0, x0, worker_wait"

# reset values of a context that was free until debug started it
  check_eq s1, 0
  pkt nop, nop, nop, "csrr a0, mstatus"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, mie"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, mscratch"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, mepc"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, mcause"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, mtval"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, prio"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, level"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, primary"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, misa"
  check_eq a0, 0x40001100
  pkt nop, nop, nop, "csrr a0, mhartid"
  check_eq a0, 1

# own copies
  li32 t0, SCRATCH1
  pkt "addi t1, x0, 9", nop, nop, "csrw mscratch, t0"
  pkt nop, nop, nop, "csrw prio, t1"
  pkt nop, nop, nop, "csrr a0, mscratch"
  check_eq a0, SCRATCH1
  pkt nop, nop, nop, "csrr a0, prio"
  check_eq a0, 9

# u mode with mie set by the return: the counter shadows read, mhartid traps.
# region 15 opens the whole address space to u mode
  pkt "addi t0, x0, -17", nop, nop, "csrw 0x7DF, x0"
  pkt nop, nop, nop, "csrw 0x7EF, t0"
  li32 t0, worker_user
  pkt nop, nop, nop, "csrw mepc, t0"
  li32 t0, MSTATUS_MPP
  pkt "addi t1, x0, 0x80", nop, nop, "csrc mstatus, t0"
  pkt nop, nop, nop, "csrs mstatus, t1"
  pkt nop, nop, nop, "mret"
worker_user:
  pkt nop, nop, nop, "csrr a1, cycle"
  pkt nop, nop, nop, "csrr a2, instret"
  pkt nop, nop, nop, "csrrs a3, cycleh, x0"
worker_user_illegal:
  pkt nop, nop, nop, "csrr a4, mhartid"
  pkt "addi t5, x0, 0x6F0", nop, nop, "jal x0, test_fail"

worker_trap:
  pkt nop, nop, nop, "csrr s2, mcause"
  pkt nop, nop, nop, "csrr s3, mepc"
  pkt nop, nop, nop, "csrr s4, mstatus"
  check_eq s2, CAUSE_ILLEGAL
  check_eq s3, worker_user_illegal
  check_eq s4, 0x80
  pkt nop, nop, nop, "csrr a0, mscratch"
  check_eq a0, SCRATCH1
  pkt "addi t0, x0, 1"
  pkt nop, nop, nop, "sw t0, 4(s0)"
worker_idle:
  pkt nop, nop, nop, "jal x0, worker_idle"

  test_end
