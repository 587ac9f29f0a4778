.include "dkd_test.inc"

# the primary (context 0) starts a divide every PERIOD cycles, which leaves
# the divider free for fewer cycles than one divide takes. Context 1 divides
# at twelve phases against that period and times each divide with mcycle.
# A displaced divide that keeps its partial result needs two periods of free
# divider here, so the watchdog bound of four periods leaves room for the
# serializing counter reads around it. A divide that restarts after each
# displacement only finishes once the primary loop ends, thousands of cycles
# later.

.equ PERIOD, 27
.equ BOUND, 4 * PERIOD
.equ ROUNDS, 12
.equ PRIMARY_LOOPS, 400

# done word of the worker, in device memory because the reference model orders
# device accesses by what the bus saw
.equ MAILBOX, DKD_DEV_BASE + 0x100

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

# packets on slot 0 only
.macro fill count
  .if \count > 0
    pkt "addi t0, t0, 1"
    fill "(\count - 1)"
  .endif
.endm

# one divide per pass, the pass being the divide, the fill and the branch
primary_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s5, 0x7FFFFFF1
  li32 s1, PRIMARY_LOOPS
  pkt "addi s6, x0, 3", "addi s7, x0, 0"
primary_loop:
  pkt "addi s1, s1, -1", "addi s6, s6, 2", "div s2, s5, s6"
  fill PERIOD - 2
  pkt "add s7, s7, s2", nop, nop, "bne s1, x0, primary_loop"
  li32 s0, MAILBOX
primary_wait:
  pkt nop, nop, nop, "lw t0, 0(s0)"
  pkt nop, nop, nop, "beq t0, x0, primary_wait"
  check_eq t0, ROUNDS
  pkt nop, nop, nop, "jal x0, test_pass"

.macro timed_divide phase
  fill \phase
  pkt nop, nop, nop, "csrr t0, mcycle"
  pkt "addi a0, a0, 1000", nop, "divu s2, a0, a1"
  pkt "add s3, s3, s2"
  pkt nop, nop, nop, "csrr t1, mcycle"
  pkt "sub t2, t1, t0", "addi t6, t6, 1"
  pkt nop, nop, nop, "bltu t2, s9, .Lin_time\@"
  pkt "addi t5, t6, 0x600", nop, nop, "jal x0, test_fail"
.Lin_time\@:
  pkt nop, nop, nop, "bgeu s8, t2, .Lnot_worst\@"
  pkt "addi s8, t2, 0"
.Lnot_worst\@:
.endm

worker_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 a0, 0xDEADBEEF
  li32 a1, 12345
  pkt "addi s9, x0, BOUND", "addi s8, x0, 0"
  pkt "addi s3, x0, 0", "addi t6, x0, 0"
  .irp phase, 0, 3, 5, 8, 11, 13, 16, 19, 21, 24, 26, 1
    timed_divide \phase
  .endr
  li32 s0, MAILBOX
  pkt nop, nop, nop, "sw t6, 0(s0)"
  pkt nop, nop, nop, "sw s8, 4(s0)"
worker_idle:
  pkt nop, nop, nop, "jal x0, worker_idle"

  test_end
