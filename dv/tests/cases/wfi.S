.include "dkd_test.inc"

  test_begin

.equ CFG_EDGE1, 1 | DKD_INTC_EDGE | DKD_INTC_EN
.equ CODE9, CAUSE_IRQ + IRQ_CODE_SRC0 + 9

# the schedule in wfi.irq pulses source 9 at cycles 3000 and 6000

  .text
test_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  pkt "addi s2, x0, 0", "addi a0, x0, CFG_EDGE1"
  pkt nop, nop, nop, "sw a0, 36(s0)"
  li32 a0, wfi_handler
  pkt nop, nop, nop, "csrw mtvec, a0"
  li32 a0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, a0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"

# sleep with interrupts enabled, the entry has mepc at the next packet
  pkt nop, nop, nop, "lw a0, 36(s0)"
  pkt nop, nop, nop, "bne s2, x0, early"
  pkt nop, nop, nop, "wfi"
after_wfi:
  pkt "addi a1, x0, 1"
  check_eq s2, 1
  check_eq s3, CODE9
  li32 a0, after_wfi
  check_reg s4, a0

# sleep with mie clear in mstatus, the wake continues without an entry
  pkt nop, nop, nop, "csrci mstatus, MSTATUS_MIE"
  pkt nop, nop, nop, "wfi"
  pkt "addi a1, a1, 1"
  check_eq s2, 1
  pkt nop, nop, nop, "csrr a0, mip"
  check_eq a0, MIE_MEIE

# the pending edge is taken once interrupts are enabled again
  pkt "addi a7, x0, 1000", "addi a6, x0, 2", nop, "csrsi mstatus, MSTATUS_MIE"
wait_second:
  pkt "addi a7, a7, -1", nop, nop, "beq s2, a6, got_second"
  pkt nop, nop, nop, "bne a7, x0, wait_second"
  pkt "addi t5, x0, 0x7ED", nop, nop, "jal x0, test_fail"
got_second:
  check_eq a1, 2

  pkt nop, nop, nop, "jal x0, test_pass"

early:
  pkt "addi t5, x0, 0x7EE", nop, nop, "jal x0, test_fail"

wfi_handler:
  pkt "addi s2, s2, 1", nop, nop, "csrr s3, mcause"
  pkt nop, nop, nop, "csrr s4, mepc"
  pkt nop, nop, nop, "mret"

  test_end
