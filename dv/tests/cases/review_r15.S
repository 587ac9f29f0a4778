.include "dkd_test.inc"

  test_begin

.equ DEV_FIFO, 0x7FFFFFE0
.equ FIFO_COUNT_OFFSET, 8
.equ CFG_EDGE5, 1 | DKD_INTC_EDGE | DKD_INTC_EN
.equ ENTRIES, 1000
.equ FIRST_VALUE, 0x5000

# the interrupt trains of the test list pulse edge source 5 every 41 or every
# 151 cycles for the whole run, so the entries land at every point of the read
# loop, including while a fifo read waits on ARREADY

  .text
test_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  li32 s1, DEV_FIFO
  li32 s2, FIRST_VALUE
  li32 s3, ENTRIES
  pkt "addi s9, x0, 0", "addi s4, x0, 0"

# fill the fifo, one device store per entry
fill:
  pkt "add a0, s2, s4", "addi s4, s4, 1", nop, nop
  pkt nop, nop, nop, "sw a0, 0(s1)"
  pkt nop, nop, nop, "bne s4, s3, fill"

  pkt nop, nop, nop, "lw a0, FIFO_COUNT_OFFSET(s1)"
  check_reg a0, s3

  li32 a0, irq_handler
  pkt nop, nop, nop, "csrw mtvec, a0"
  li32 a0, MIE_MEIE
  pkt "addi a1, x0, CFG_EDGE5", nop, nop, "csrw mie, a0"
  pkt nop, nop, nop, "sw a1, 20(s0)"
  pkt "addi s4, x0, 0", nop, nop, "csrsi mstatus, MSTATUS_MIE"

# every pop must return the next value, so a read that reached the bus twice
# or was dropped shows as a gap
drain:
  pkt "add a2, s2, s4", nop, nop, "lw a0, 0(s1)"
  pkt "addi s4, s4, 1", nop, nop, "bne a0, a2, lost_entry"
  pkt nop, nop, nop, "bne s4, s3, drain"

  pkt nop, nop, nop, "csrci mstatus, MSTATUS_MIE"
  pkt nop, nop, nop, "lw a0, FIFO_COUNT_OFFSET(s1)"
  check_eq a0, 0
  pkt "sltiu a3, s9, 8"
  check_eq a3, 0
  pkt nop, nop, nop, "jal x0, test_pass"

lost_entry:
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

irq_handler:
  pkt "addi s9, s9, 1", nop, nop, "mret"

  test_end
