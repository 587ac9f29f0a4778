.include "dkd_test.inc"

# context 1 divides and then commits a split packet whose position-2 multiply
# is held while the primary owns both alu slots. The distance is swept one
# cycle at a time in every phase of the primary loop, so that some split
# packets commit through write port 2 in the cycle the divide finishes.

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

# primary: both alu slots busy two cycles out of three, slot 2 always free
primary_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s0, MAILBOX
  pkt "addi s1, x0, 0", "lui s2, 1"
primary_busy:
  pkt "addi s1, s1, 1", "addi s2, s2, -1"
  pkt "addi s3, s3, 1", "addi s4, s4, -1"
  pkt nop, nop, nop, "bne s2, x0, primary_busy"
primary_wait:
  pkt nop, nop, nop, "lw t0, 0(s0)"
  pkt nop, nop, nop, "beq t0, x0, primary_wait"
  check_eq t0, 72
  pkt nop, nop, nop, "jal x0, test_pass"

# slot-2 packets that issue one a cycle
.macro fill count
  .if \count > 0
    pkt nop, nop, "mul t0, a2, a3"
    .if \count > 1
      pkt nop, nop, "mul t1, a3, a2"
      fill "(\count - 2)"
    .endif
  .endif
.endm

.macro collide phase, distance
  fill \phase
  pkt "addi a0, a0, 97", nop, "div s2, a0, a1"
  fill \distance
  pkt "addi s3, s3, 1", "addi s4, s4, 3", "mul s5, a2, a3"
  pkt "add s6, s6, s2", "add s7, s7, s5"
  pkt "addi a2, a2, 5", "addi t2, t2, 1"
.endm

worker_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 a0, 1000003
  li32 a2, 0x00012345
  pkt "addi a1, x0, -7", "addi a3, x0, 321"
  pkt "addi t2, x0, 0", "addi s3, x0, 0"
  .irp distance, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
    collide 0, \distance
    collide 1, \distance
    collide 2, \distance
  .endr
  check_eq s3, 72
  li32 s0, MAILBOX
  pkt nop, nop, nop, "sw t2, 0(s0)"
worker_idle:
  pkt nop, nop, nop, "jal x0, worker_idle"

  test_end
