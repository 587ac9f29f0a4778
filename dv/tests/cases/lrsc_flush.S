.include "dkd_test.inc"

  test_begin

.equ CFG_EDGE5, 5 | DKD_INTC_EDGE | DKD_INTC_EN
.equ SWEEP, 40

# one sweep step: clear the reservation, raise source 5, run n filler packets
# and then lr.w, so that the entry lands on the lr.w in some step
.macro flush_step n
  pkt nop, nop, nop, "sc.w a1, s1, (s0)"
  pkt "addi s8, s8, 1", nop, nop, "sw s9, 0(s5)"
  .rept \n
  pkt "addi a6, a6, 1"
  .endr
  pkt nop, nop, nop, "lr.w a2, (s0)"
  pkt "addi a7, x0, 200"
.Lstep_wait\@:
  pkt "addi a7, a7, -1", nop, nop, "beq s7, s8, .Lstep_done\@"
  pkt nop, nop, nop, "bne a7, x0, .Lstep_wait\@"
  pkt "addi t5, x0, 0x7F0", nop, nop, "jal x0, test_fail"
.Lstep_done\@:
.endm

  .text
test_main:
  li32 s0, lrsc_data
  li32 s1, 0x600DF00D
  li32 s2, 0x0BADC0DE
  li32 s3, 0x5EC0DA1A
  li32 s4, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  li32 s5, DKD_TB_IRQ_LO
  pkt "addi s7, x0, 0", "addi s8, x0, 0", nop, "sw x0, 0(s5)"
  pkt "addi s9, x0, 1 << 5", "addi a0, x0, CFG_EDGE5"
  pkt nop, nop, nop, "sw s1, 0(s0)"

# lr.w in the shadow of a taken branch that is predicted not taken
  pkt nop, nop, nop, "sc.w a1, s1, (s0)"
  check_eq a1, 1
  pkt "addi a0, x0, 1"
  pkt nop, nop, nop, "bne a0, x0, shadow_done"
  pkt nop, nop, nop, "lr.w a2, (s0)"
shadow_done:
  pkt nop, nop, nop, "sc.w a1, s2, (s0)"
  check_eq a1, 1
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_reg a2, s1

# interrupt entries swept across an lr.w, the handler tries sc.w
  li32 a0, lrsc_handler
  pkt nop, nop, nop, "csrw mtvec, a0"
  li32 a0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, a0"
  pkt "addi a0, x0, CFG_EDGE5"
  pkt nop, nop, nop, "sw a0, 20(s4)"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"

  .set step, 0
  .rept SWEEP
  flush_step step
  .set step, step + 1
  .endr

  check_eq s7, SWEEP
  pkt nop, nop, nop, "jal x0, test_pass"

# sc.w must fail unless the lr.w committed before the entry
  .balign 16
lrsc_handler:
  pkt nop, nop, nop, "sc.w a1, s3, (s0)"
  pkt "addi s7, s7, 1", nop, nop, "sw x0, 0(s5)"
  pkt nop, nop, nop, "mret"

  test_end

  .data
  .balign 16
lrsc_data:
  .space 32
