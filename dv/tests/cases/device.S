.include "dkd_test.inc"

  test_begin

  .text
test_main:
  li32 s0, DKD_DEV_BASE + 0x1000
  li32 s1, DKD_SYS_BASE
  li32 s2, 0xC0FFEE11
  li32 s3, 0x12345678

# device store then device load, same and different addresses
  pkt nop, nop, nop, "sw s2, 0(s0)"
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_reg a0, s2
  pkt nop, nop, nop, "sw s3, 4(s0)"
  pkt nop, nop, nop, "lw a0, 0(s0)"
  pkt nop, nop, nop, "lw a1, 4(s0)"
  check_reg a0, s2
  check_reg a1, s3
  pkt nop, nop, nop, "sw s3, 0(s0)"
  pkt nop, nop, nop, "sw s2, 0(s0)"
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_reg a0, s2

# sub-word device accesses
  pkt "addi a2, x0, 0x5A", nop, nop, "sw x0, 8(s0)"
  pkt nop, nop, nop, "sb a2, 9(s0)"
  li32 a3, 0x00008001
  pkt nop, nop, nop, "sh a3, 10(s0)"
  pkt nop, nop, nop, "lbu a0, 9(s0)"
  check_eq a0, 0x5A
  pkt nop, nop, nop, "lh a0, 10(s0)"
  check_eq a0, 0xFFFF8001
  pkt nop, nop, nop, "lhu a0, 10(s0)"
  check_eq a0, 0x00008001
  pkt nop, nop, nop, "lb a0, 11(s0)"
  check_eq a0, 0xFFFFFF80
  pkt nop, nop, nop, "lw a0, 8(s0)"
  check_eq a0, 0x80015A00

# a run of device stores reaches the bus in order
  li32 a4, 0x01010101
  pkt "addi a5, x0, 0"
  pkt "add a5, a5, a4", nop, nop, "sw a5, 16(s0)"
  pkt "add a5, a5, a4", nop, nop, "sw a5, 20(s0)"
  pkt "add a5, a5, a4", nop, nop, "sw a5, 24(s0)"
  pkt "add a5, a5, a4", nop, nop, "sw a5, 28(s0)"
  pkt "add a5, a5, a4", nop, nop, "sw a5, 16(s0)"
  pkt "add a5, a5, a4", nop, nop, "sw a5, 20(s0)"
  pkt nop, nop, nop, "lw a0, 16(s0)"
  check_eq a0, 0x04040404
  pkt nop, nop, nop, "lw a0, 20(s0)"
  check_eq a0, 0x05050505
  pkt nop, nop, nop, "lw a0, 24(s0)"
  check_eq a0, 0x02020202
  pkt nop, nop, nop, "lw a0, 28(s0)"
  check_eq a0, 0x03030303

# a device word never written reads 0
  pkt nop, nop, nop, "lw a0, 0x100(s0)"
  check_eq a0, 0

# d-tcm and device accesses interleaved
  li32 s6, device_data
  pkt nop, nop, nop, "sw s3, 0(s6)"
  pkt nop, nop, nop, "sw s2, 32(s0)"
  pkt nop, nop, nop, "lw a0, 0(s6)"
  pkt nop, nop, nop, "lw a1, 32(s0)"
  check_reg a0, s3
  check_reg a1, s2

# system registers through core loads and stores
  li32 s7, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  pkt nop, nop, nop, "lw a0, DKD_SR_ID(s1)"
  check_eq a0, DKD_ID_VALUE
  pkt nop, nop, nop, "lw a0, DKD_SR_PRIMARY(s1)"
  check_eq a0, 0
  pkt nop, nop, nop, "lw a0, DKD_SR_CTX_STATE(s1)"
  check_eq a0, 1
  pkt nop, nop, nop, "lw a0, 0x14(s1)"
  check_eq a0, 0
  li32 s8, DKD_SYS_BASE + DKD_SR_CNT_CTRL
  pkt nop, nop, nop, "lw a0, 0(s8)"
  check_eq a0, 1
  pkt nop, nop, nop, "lw a0, 8(s8)"
  pkt nop, nop, nop, "lw a1, 8(s8)"
  pkt "sub a2, a1, a0"
  pkt nop, nop, nop, "bge x0, a2, counter_stuck"
  pkt "addi a0, x0, 0x325"
  pkt nop, nop, nop, "sw a0, 12(s7)"
  pkt nop, nop, nop, "lw a1, 12(s7)"
  check_eq a1, 0x325
  pkt nop, nop, nop, "sw x0, 12(s7)"
  pkt "addi a0, x0, 0x25", "addi a2, x0, 0x01"
  pkt nop, nop, nop, "sb a0, 16(s7)"
  pkt nop, nop, nop, "sb a2, 17(s7)"
  pkt nop, nop, nop, "lw a1, 16(s7)"
  check_eq a1, 0x125
  pkt nop, nop, nop, "sw x0, 16(s7)"
  pkt "addi a0, x0, 7"
  pkt nop, nop, nop, "sw a0, DKD_SR_INTC_THRESH0 - DKD_SR_INTC_CFG0(s7)"
  pkt nop, nop, nop, "lw a1, DKD_SR_INTC_THRESH0 - DKD_SR_INTC_CFG0(s7)"
  check_eq a1, 7
  pkt nop, nop, nop, "sw x0, DKD_SR_INTC_THRESH0 - DKD_SR_INTC_CFG0(s7)"

# a failed device write sets the error status without a trap
  li32 s4, DKD_TB_ERR_BASE + 0x10
  pkt nop, nop, nop, "sw s2, 0(s4)"
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s1)"
  check_eq a0, 1
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR_ADDR(s1)"
  check_eq a0, DKD_TB_ERR_BASE + 0x10
  pkt "addi a1, x0, 1"
  pkt nop, nop, nop, "sw a1, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s1)"
  check_eq a0, 0

# the bus-error local interrupt
  li32 a0, buserr_handler
  pkt nop, nop, nop, "csrw mtvec, a0"
  li32 a0, MIE_BUSERR
  pkt "addi s5, x0, 0", nop, nop, "csrw mie, a0"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
  pkt "addi a1, x0, 200", nop, nop, "sw s2, 0x20(s4)"
wait_buserr:
  pkt "addi a1, a1, -1", nop, nop, "bne s5, x0, got_buserr"
  pkt nop, nop, nop, "bne a1, x0, wait_buserr"
  pkt "addi t5, x0, 0x7FD", nop, nop, "jal x0, test_fail"
got_buserr:
  pkt nop, nop, nop, "csrci mstatus, MSTATUS_MIE"
  pkt nop, nop, nop, "csrw mie, x0"
  check_eq s5, CAUSE_IRQ + IRQ_CODE_BUSERR
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s1)"
  check_eq a0, 0

  pkt nop, nop, nop, "jal x0, test_pass"

counter_stuck:
  pkt "addi t5, x0, 0x7FE", nop, nop, "jal x0, test_fail"

# clears the status and reads it back so that the interrupt has dropped
buserr_handler:
  pkt "addi t3, x0, 1", nop, nop, "csrr s5, mcause"
  pkt nop, nop, nop, "sw t3, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "lw t4, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "mret"

  test_end

  .data
  .balign 16
device_data:
  .space 16
