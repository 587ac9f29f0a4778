.include "dkd_test.inc"

  test_begin

.equ CFG_EDGE5, 1 | DKD_INTC_EDGE | DKD_INTC_EN
.equ ACQUIRES, 300
.equ RETRY_LIMIT, 3000

# the interrupt train of the test list pulses source 5 every 37 cycles for
# the whole run, so entries fall before, on and after the sc.w packet

  .text
test_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  li32 s1, lock_word
  li32 s6, sc_packet
  li32 s7, after_sc
  li32 s3, ACQUIRES
  li32 s5, RETRY_LIMIT
  pkt "addi s2, x0, 1", "addi s4, x0, 0"
  pkt "addi s9, x0, 0", "addi s10, x0, 0"
  pkt "addi t1, x0, 1"

  li32 a0, irq_handler
  pkt nop, nop, nop, "csrw mtvec, a0"
  li32 a0, MIE_MEIE
  pkt "addi a1, x0, CFG_EDGE5", nop, nop, "csrw mie, a0"
  pkt nop, nop, nop, "sw a1, 20(s0)"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"

acquire:
  pkt "addi s10, s10, 1", nop, nop, "lr.w t0, (s1)"
  pkt nop, nop, nop, "beq s10, s5, retry_limit"
  pkt nop, nop, nop, "bne t0, x0, acquire"
sc_packet:
  pkt nop, nop, nop, "sc.w t1, s2, (s1)"
after_sc:
  pkt nop, nop, nop, "bne t1, x0, acquire"

# critical section, then release
  pkt "addi s4, s4, 1", nop, nop, "lw a0, 4(s1)"
  pkt "addi a0, a0, 1"
  pkt nop, nop, nop, "sw a0, 4(s1)"
  pkt "addi t1, x0, 1", nop, nop, "sw x0, 0(s1)"
  pkt nop, nop, nop, "bne s4, s3, acquire"

  pkt nop, nop, nop, "csrci mstatus, MSTATUS_MIE"
  pkt nop, nop, nop, "lw a0, 0(s1)"
  check_eq a0, 0
  pkt nop, nop, nop, "lw a0, 4(s1)"
  check_eq a0, ACQUIRES
  pkt "sltiu a3, s9, 20"
  check_eq a3, 0
  pkt nop, nop, nop, "jal x0, test_pass"

retry_limit:
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

# an entry on the sc.w packet means it has not run, so the lock must still be
# free. an entry after it with a successful result means the lock is held
irq_handler:
  pkt "addi s9, s9, 1", nop, nop, "csrr t3, mepc"
  pkt nop, nop, nop, "lw t4, 0(s1)"
  pkt nop, nop, nop, "beq t3, s6, entry_on_sc"
  pkt nop, nop, nop, "bne t3, s7, irq_return"
  pkt nop, nop, nop, "bne t1, x0, irq_return"
  pkt nop, nop, nop, "bne t4, s2, lock_wrong"
irq_return:
  pkt nop, nop, nop, "mret"
entry_on_sc:
  pkt nop, nop, nop, "beq t4, x0, irq_return"
lock_wrong:
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"

  test_end

  .data
  .balign 16
lock_word:
  .word 0, 0, 0, 0
