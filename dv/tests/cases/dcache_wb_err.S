.include "dkd_test.inc"

  test_begin

.equ LINE_FLUSHED, 0x80000000
.equ LINE_EVICTED, 0x80000040
.equ SET_STRIDE, 0x2000
.equ EVICTING_LOADS, 8

# the testbench answers writes of the two lines above with SLVERR and their
# reads with OKAY, so both become dirty, and it starts context 1 at 0x100.
# Context 1 alone touches their sets, so every write-back error is its own
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"

  .text
test_main:
  li32 s0, done_flag
  li32 s1, DKD_SYS_BASE
  li32 s8, 10000
wait_done:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, 0(s0)"
  pkt nop, nop, nop, "bne a0, x0, ctx1_done"
  pkt nop, nop, nop, "bne s8, x0, wait_done"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
ctx1_done:
  check_eq a0, 1
  pkt nop, nop, nop, "lw a1, DKD_SR_BUSERR(s1)"
  check_eq a1, 0
  pkt nop, nop, nop, "jal x0, test_pass"

ctx1_main:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s1, DKD_SYS_BASE
  li32 s2, 0x600DF00D

# a dirty line flushed by a cmo, whose response fence waits for
  li32 s0, LINE_FLUSHED
  pkt nop, nop, nop, "sw s2, 8(s0)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "dflush s0"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s1)"
  check_eq a0, 2
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR_ADDR(s1)"
  check_eq a0, LINE_FLUSHED
  pkt "addi a1, x0, 2"
  pkt nop, nop, nop, "sw a1, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s1)"
  check_eq a0, 0

# a dirty line evicted by a load miss of the same set, reported through the
# bus-error interrupt
  li32 s3, LINE_EVICTED
  li32 t0, wb_handler
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 t0, MIE_BUSERR
  pkt "addi s5, x0, 0", nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "sw s2, 4(s3)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
  pkt "addi a0, s3, 0", "addi a2, x0, EVICTING_LOADS"
  pkt "lui a3, %hi(SET_STRIDE)"
evict:
  pkt "add a0, a0, a3", "addi a2, a2, -1"
  pkt nop, nop, nop, "lw t1, 0(a0)"
  pkt nop, nop, nop, "bne a2, x0, evict"
  li32 s8, 3000
wait_irq:
  pkt "addi s8, s8, -1", nop, nop, "bne s5, x0, got_irq"
  pkt nop, nop, nop, "bne s8, x0, wait_irq"

# no interrupt: the status is read so that the model compares it
  pkt nop, nop, nop, "csrci mstatus, MSTATUS_MIE"
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "lw a1, DKD_SR_BUSERR_ADDR(s1)"
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"
got_irq:
  pkt nop, nop, nop, "csrci mstatus, MSTATUS_MIE"
  check_eq s5, CAUSE_IRQ + IRQ_CODE_BUSERR
  check_eq s6, 2
  check_eq s7, LINE_EVICTED

  li32 t0, done_flag
  pkt "addi t1, x0, 1"
  pkt nop, nop, nop, "sw t1, 0(t0)"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

# records the cause and the error state, clears it and masks the interrupt
wb_handler:
  pkt "addi t3, x0, 2", nop, nop, "csrr s5, mcause"
  pkt nop, nop, nop, "lw s6, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "lw s7, DKD_SR_BUSERR_ADDR(s1)"
  pkt nop, nop, nop, "sw t3, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "lw t4, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "csrw mie, x0"
  pkt nop, nop, nop, "mret"

  test_end

  .data
  .balign 16
done_flag:
  .word 0
