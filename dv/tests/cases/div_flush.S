.include "dkd_test.inc"

# every divide is div s2, s2, s3 with s3 = -1, so a divide that is flushed
# after it has started and still writes s2 leaves s2 with the wrong sign

.equ IRQ_SWEEP, 80
.equ TRAP_SWEEP, 4
.equ DIVIDES, IRQ_SWEEP + TRAP_SWEEP
.equ START_VALUE, 12345
# go and done words of the hand-over, in device memory because the reference
# model orders device accesses by what the bus saw
.equ MAILBOX, DKD_DEV_BASE + 0x100
.equ CFG_CTX0, 1 | DKD_INTC_EDGE | DKD_INTC_EN
.equ CFG_CTX1, 1 | DKD_INTC_EDGE | DKD_INTC_EN | (1 << DKD_INTC_TARGET_SHIFT)

  .section .text.boot, "ax"
  .globl _start
_start:
  pkt nop, nop, nop, "jal x0, primary_main"
  pkt nop, nop, nop, "jal x0, worker_main"

# interrupts drop their testbench source and count entries at the divide
# packet (s11). Misaligned loads are retried with a5 one lower, which makes
# the load aligned
trap_handler:
  pkt nop, nop, nop, "csrr t3, mcause"
  pkt nop, nop, nop, "blt t3, x0, handler_irq"
  pkt "addi t4, x0, CAUSE_LOAD_MISALIGN"
  pkt nop, nop, nop, "bne t3, t4, handler_bad"
  pkt "addi a5, a5, -1", "addi s9, s9, 1"
  pkt nop, nop, nop, "mret"
handler_irq:
  pkt nop, nop, nop, "csrr t3, mepc"
  pkt nop, nop, nop, "bne t3, s11, handler_irq_done"
  pkt "addi s7, s7, 1"
handler_irq_done:
  pkt "addi s8, s8, 1", nop, nop, "sw x0, 0(a7)"
  pkt nop, nop, nop, "mret"
handler_bad:
  pkt "addi t5, t3, 0x700", nop, nop, "jal x0, test_fail"

  .text

# alu-only packets
.macro fill count
  .if \count > 0
    pkt "addi t0, t0, 1", "xor t1, t1, t0"
    fill "(\count - 1)"
  .endif
.endm

# spin until the handler has counted s10 interrupts
.macro wait_irq
  pkt "addi s10, s10, 1", "addi t1, x0, 500"
.Lwait\@:
  pkt "addi t1, t1, -1", nop, nop, "beq s8, s10, .Lwait_done\@"
  pkt nop, nop, nop, "bne t1, x0, .Lwait\@"
  pkt "addi t5, x0, 0x7F0", nop, nop, "jal x0, test_fail"
.Lwait_done\@:
.endm

.macro irq_once distance
  li32 s11, .Ldivide\@
  pkt nop, nop, nop, "sw a6, 0(a7)"
  fill \distance
.Ldivide\@:
  pkt "addi s4, s4, 1", nop, "div s2, s2, s3"
  pkt "add s5, s5, s2"
  wait_irq
.endm

# the load overlaps the byte store in part, so the divide packet waits at wb
# until the store drains, which widens the window for the interrupt
.macro wait_once distance
  li32 s11, .Ldivide\@
  pkt nop, nop, nop, "sw a6, 0(a7)"
  fill \distance
  pkt nop, nop, nop, "sb a2, 1(a4)"
.Ldivide\@:
  pkt "addi s4, s4, 1", nop, "div s2, s2, s3", "lw a3, 0(a4)"
  pkt "add s5, s5, s2"
  wait_irq
.endm

.macro trap_once distance
  li32 a5, load_word
  fill \distance
  pkt "addi s4, s4, 1", nop, "div s2, s2, s3", "lw t2, 1(a5)"
  pkt "add s5, s5, s2"
.endm

# the sweep, run by context 0 and then by context 1, each with its own
# interrupt source in a6 and a7. The interrupt moves one packet at a time
# across the divide packet, first alone, then with the packet waiting at wb
sweep:
  li32 s2, START_VALUE
  pkt "addi s3, x0, -1", "addi s4, x0, 0"
  pkt "addi s5, x0, 0", "addi s8, x0, 0"
  pkt "addi s9, x0, 0", "addi s10, x0, 0"
  pkt "addi s7, x0, 0", "addi s11, x0, 0"
  .irp distance, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39
    irq_once \distance
  .endr
  li32 a4, store_word
  pkt "addi a2, x0, 0x5A"
  .irp distance, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39
    wait_once \distance
  .endr
  .irp distance, 0, 1, 2, 3
    trap_once \distance
  .endr
  check_eq s4, DIVIDES
  check_eq s8, IRQ_SWEEP
  check_eq s9, TRAP_SWEEP
  check_eq s2, START_VALUE
  check_eq t2, 0x5A5AA5A5
  check_eq a3, 0x11225A44

# at least one interrupt must have been taken with mepc at a divide packet,
# or the sweep has drifted away from the divide
  pkt "addi t5, x0, 0x7E0", nop, nop, "bne s7, x0, sweep_hit"
  pkt nop, nop, nop, "jal x0, test_fail"
sweep_hit:
  pkt nop, nop, nop, "jalr x0, 0(ra)"

# interrupts on, through the shared handler in direct mode
.macro irq_setup
  li32 t0, trap_handler
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 t0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
.endm

primary_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  pkt "addi t0, x0, CFG_CTX0", "addi t1, x0, CFG_CTX1"
  pkt nop, nop, nop, "sw t0, 4 * 5(s0)"
  pkt nop, nop, nop, "sw t1, 4 * 40(s0)"
  irq_setup
  li32 a7, DKD_TB_IRQ_LO
  pkt "addi a6, x0, 1 << 5"
  pkt nop, nop, nop, "jal ra, sweep"

# hand over to context 1 and wait for it
  li32 s0, MAILBOX
  pkt "addi t0, x0, 1"
  pkt nop, nop, nop, "sw t0, 0(s0)"
primary_wait:
  pkt nop, nop, nop, "lw t0, 4(s0)"
  pkt nop, nop, nop, "beq t0, x0, primary_wait"
  check_eq t0, DIVIDES
  pkt nop, nop, nop, "jal x0, test_pass"

worker_main:
  irq_setup
  li32 s0, MAILBOX
worker_wait:
  pkt nop, nop, nop, "lw t0, 0(s0)"
  pkt nop, nop, nop, "beq t0, x0, worker_wait"
  li32 a7, DKD_TB_IRQ_HI
  pkt "addi a6, x0, 1 << (40 - 32)"
  pkt nop, nop, nop, "jal ra, sweep"
  pkt nop, nop, nop, "sw s4, 4(s0)"
worker_idle:
  pkt nop, nop, nop, "jal x0, worker_idle"

  test_end

  .data
  .balign 16
load_word:
  .word 0x5A5AA5A5
store_word:
  .word 0x11223344
