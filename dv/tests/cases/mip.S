.include "dkd_test.inc"

  test_begin

.equ CFG_EDGE3, 3 | DKD_INTC_EDGE | DKD_INTC_EN

  .text
test_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  li32 s1, DKD_TB_IRQ_LO
  li32 s2, DKD_SYS_BASE + DKD_SR_INTC_PEND_LO
  pkt "addi a0, x0, CFG_EDGE3", nop, nop, "sw x0, 0(s1)"
  pkt "addi a1, x0, 1 << 5", nop, nop, "sw a0, 20(s0)"

# a pending source with mie and mstatus.mie clear
  pkt nop, nop, nop, "csrw mie, x0"
  pkt nop, nop, nop, "sw a1, 0(s1)"
  pkt "addi a7, x0, 200"
wait_pending:
  pkt "addi a7, a7, -1", nop, nop, "lw a2, 0(s2)"
  pkt "and a2, a2, a1"
  pkt nop, nop, nop, "bne a2, x0, pending"
  pkt nop, nop, nop, "bne a7, x0, wait_pending"
  pkt "addi t5, x0, 0x7F0", nop, nop, "jal x0, test_fail"
pending:
  pkt nop, nop, nop, "csrr a0, mip"
  check_eq a0, MIE_MEIE

# enabled in mie, still held off by mstatus.mie
  li32 a3, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, a3"
  pkt nop, nop, nop, "csrr a0, mip"
  check_eq a0, MIE_MEIE

# cleared through the pending register
  pkt nop, nop, nop, "sw a1, 0(s2)"
  pkt nop, nop, nop, "lw a2, 0(s2)"
  check_eq a2, 0
  pkt nop, nop, nop, "csrr a0, mip"
  check_eq a0, 0
  pkt nop, nop, nop, "csrw mie, x0"

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end
