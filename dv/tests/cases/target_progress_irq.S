.include "dkd_test.inc"

  test_begin

.equ ITERATIONS, 2000
.equ CFG_EDGE5_CTX3, 1 | DKD_INTC_EDGE | DKD_INTC_EN | (3 << DKD_INTC_TARGET_SHIFT)
.equ CFG_LEVEL38_CTX1, 2 | DKD_INTC_EN | (1 << DKD_INTC_TARGET_SHIFT)
.equ CFG_LEVEL39_CTX2, 2 | DKD_INTC_EN | (2 << DKD_INTC_TARGET_SHIFT)
.equ STORM, (1 << 6) | (1 << 7)

# the testbench starts contexts 1, 2 and 3 at 0x100, 0x200 and 0x300 and
# pulses edge source 5 whenever context 3 sleeps
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, storm_main"
  .balign 256
  pkt nop, nop, nop, "jal x0, storm_main"
  .balign 256
  pkt nop, nop, nop, "jal x0, waiter_main"

# level sources 38 and 39 stay high while the primary runs, so contexts 1
# and 2 are entered again as soon as each handler returns
  .text
test_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  li32 s1, DKD_TB_IRQ_HI
  pkt "addi a0, x0, CFG_EDGE5_CTX3", "addi s2, x0, 0"
  pkt nop, nop, nop, "sw a0, 20(s0)"
  li32 a0, CFG_LEVEL38_CTX1
  pkt nop, nop, nop, "sw a0, 152(s0)"
  li32 a0, CFG_LEVEL39_CTX2
  pkt nop, nop, nop, "sw a0, 156(s0)"
  pkt "addi a0, x0, STORM"
  pkt nop, nop, nop, "sw a0, 0(s1)"
  li32 s2, ITERATIONS
  pkt "addi a1, x0, 3", "addi a2, x0, 5", "accclr acc0"
  pkt "addi s3, x0, 0", "addi s4, x0, 0"
  pkt "addi s5, x0, 0", "addi s6, x0, 0"
  pkt "addi s7, x0, 0"
primary_loop:
  pkt "addi s3, s3, 1", nop, "dmac acc0, a1, a2", nop
  pkt nop, "addi s4, s4, 1", nop, nop
  pkt "addi s2, s2, -1", nop, nop, "bne s2, x0, primary_loop"
  pkt nop, nop, nop, "sw x0, 0(s1)"
  pkt nop, nop, nop, "jal x0, test_pass"

# contexts 1 and 2 at the highest priority fill every slot kind, between
# entries and in the first packet of each handler
storm_main:
  pkt "addi s5, x0, 0", "addi a3, x0, 3", "accclr acc0"
  pkt "addi a4, x0, 7", "addi a1, x0, 0", "accclr acc1"
  pkt "addi a2, x0, 0", "addi t1, x0, 0"
  pkt "addi t2, x0, 0"
  li32 s0, storm_data
  li32 t0, storm_handler
  pkt "addi a0, x0, 15", nop, nop, "csrw mtvec, t0"
  pkt nop, nop, nop, "csrw prio, a0"
  li32 t0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
storm_loop:
  pkt "addi a1, a1, 1", "addi a2, a2, 1", "dmac acc0, a3, a4", "lw a5, 0(s0)"
  pkt "addi a1, a1, 1", "addi a2, a2, 1", "dmac acc0, a3, a4", "jal x0, storm_loop"

  .balign 64
storm_handler:
  pkt "addi t1, t1, 1", "addi t2, t2, 1", "dmac acc1, a3, a4", "lw t3, 8(s0)"
  pkt "addi s5, s5, 1", nop, nop, "mret"

# context 3 at the lowest priority: one operation of each kind per packet,
# then a sleep in wfi
waiter_main:
  pkt "addi s6, x0, 0", "addi a1, x0, 5", "accclr acc0"
  pkt "addi a2, x0, 9", "addi a3, x0, 0"
  li32 s0, storm_data
  li32 t0, waiter_handler
  pkt "addi a0, x0, 0", nop, nop, "csrw mtvec, t0"
  pkt nop, nop, nop, "csrw prio, a0"
  li32 t0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
waiter_loop:
  .rept 8
  pkt "addi a3, a3, 1"
  pkt nop, nop, "dmac acc0, a1, a2"
  pkt nop, nop, nop, "lw a4, 4(s0)"
  .endr
  pkt nop, nop, nop, "wfi"
  pkt nop, nop, nop, "jal x0, waiter_loop"

  .balign 64
waiter_handler:
  pkt "addi s6, s6, 1", nop, nop, "lw t1, 8(s0)"
  pkt nop, nop, nop, "mret"

  test_end

  .data
  .balign 16
storm_data:
  .word 0x11, 0x22, 0x33, 0x44
