.include "dkd_test.inc"

  test_begin

.equ CFG_EDGE3, 3 | DKD_INTC_EDGE | DKD_INTC_EN
.equ CFG_LEVEL2, 2 | DKD_INTC_EN
.equ CFG_EDGE5, 5 | DKD_INTC_EDGE | DKD_INTC_EN
.equ CODE5, CAUSE_IRQ + IRQ_CODE_SRC0 + 5
.equ CODE6, CAUSE_IRQ + IRQ_CODE_SRC0 + 6
.equ CODE7, CAUSE_IRQ + IRQ_CODE_SRC0 + 7

# wait until s2 counts n handler entries, fail after about 1000 loops
.macro wait_irq n
  pkt "addi a7, x0, 1000", "addi a6, x0, \n"
.Lwait\@:
  pkt "addi a7, a7, -1", nop, nop, "beq s2, a6, .Lwait_done\@"
  pkt nop, nop, nop, "bne a7, x0, .Lwait\@"
  pkt "addi t5, x0, 0x7F0 + \n", nop, nop, "jal x0, test_fail"
.Lwait_done\@:
.endm

# drive irq_src[31:0] from the testbench register
.macro raise value
  li32 a5, \value
  pkt nop, nop, nop, "sw a5, 0(s1)"
.endm

  .text
test_main:
  li32 s0, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  li32 s1, DKD_TB_IRQ_LO
  li32 s6, irq_order
  pkt "addi s2, x0, 0", nop, nop, "sw x0, 0(s1)"

# vectored mode with external interrupts enabled
  li32 a0, vector_table + 1
  pkt nop, nop, nop, "csrw mtvec, a0"
  li32 a0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, a0"
  pkt "addi a0, x0, CFG_EDGE3", "addi a1, x0, CFG_LEVEL2"
  pkt "addi a2, x0, CFG_EDGE5", nop, nop, "sw a0, 20(s0)"
  pkt nop, nop, nop, "sw a1, 24(s0)"
  pkt nop, nop, nop, "sw a2, 28(s0)"
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"

# edge source 5, entry at its vector with the level raised to its priority
  raise 1 << 5
edge_wait_start:
  wait_irq 1
edge_wait_end:
  check_eq s3, CODE5
  check_eq s5, 0x03
  li32 a0, edge_wait_start
  pkt nop, nop, nop, "bltu s4, a0, mepc_wrong"
  li32 a0, edge_wait_end
  pkt nop, nop, nop, "bgeu s4, a0, mepc_wrong"
  pkt nop, nop, nop, "csrr a0, level"
  check_eq a0, 0
  pkt nop, nop, nop, "csrr a0, mstatus"
  pkt "andi a0, a0, MSTATUS_MIE"
  check_eq a0, MSTATUS_MIE

# level source 6, the handler drops it before returning
  raise 1 << 6
  wait_irq 2
  check_eq s3, CODE6
  check_eq s5, 0x02

# two edges at once, the higher priority is taken first
  pkt nop, nop, nop, "csrci mstatus, MSTATUS_MIE"
  raise (1 << 5) | (1 << 7)
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
  wait_irq 4
  pkt nop, nop, nop, "lw a0, 12(s6)"
  check_eq a0, CODE7
  pkt nop, nop, nop, "lw a0, 16(s6)"
  check_eq a0, CODE5

# a threshold at the source priority holds it back
  li32 s7, DKD_SYS_BASE + DKD_SR_INTC_THRESH0
  pkt "addi a0, x0, 3", nop, nop, "sw x0, 0(s1)"
  pkt nop, nop, nop, "sw a0, 0(s7)"
  raise 1 << 5
  pkt "addi a7, x0, 100"
threshold_hold:
  pkt "addi a7, a7, -1"
  pkt nop, nop, nop, "bne a7, x0, threshold_hold"
  check_eq s2, 4
  pkt nop, nop, nop, "sw x0, 0(s7)"
  wait_irq 5
  check_eq s3, CODE5

# mie masks the source
  pkt nop, nop, nop, "csrw mie, x0"
  raise 1 << 5
  pkt "addi a7, x0, 100"
mie_hold:
  pkt "addi a7, a7, -1"
  pkt nop, nop, nop, "bne a7, x0, mie_hold"
  check_eq s2, 5
  li32 a0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, a0"
  wait_irq 6

# divides and loads in flight while the interrupt is taken
  raise 1 << 5
  li32 a0, 1000003
  pkt "addi a1, x0, 7", "addi a2, x0, 0", nop, "lw a3, 0(s6)"
  pkt nop, nop, "div a2, a0, a1", "lw a3, 4(s6)"
  pkt nop, nop, "rem a4, a0, a1", "lw a3, 8(s6)"
  pkt "addi a1, a1, 2", nop, "divu s8, a0, a1"
  pkt nop, nop, "mul a0, a0, a1"
  wait_irq 7
  check_eq a2, 142857
  check_eq a4, 4
  check_eq s8, 142857
  check_eq a0, 9000027
  check_eq a3, CODE6

# direct mode sends the interrupt to the base
  pkt nop, nop, nop, "csrci mstatus, MSTATUS_MIE"
  use_trap_recorder
  pkt nop, nop, nop, "csrsi mstatus, MSTATUS_MIE"
  raise 1 << 5
  pkt "addi a7, x0, 1000"
direct_wait:
  pkt "addi a7, a7, -1"
  pkt nop, nop, nop, "bne a7, x0, direct_wait"
  pkt nop, nop, nop, "csrci mstatus, MSTATUS_MIE"
  check_trap_count 1
  li32 s11, trap_log + 16
  pkt nop, nop, nop, "lw s10, 0(s11)"
  check_eq s10, CODE5
  check_eq s2, 7

  pkt nop, nop, nop, "jal x0, test_pass"

mepc_wrong:
  pkt "addi t5, x0, 0x7EF", nop, nop, "jal x0, test_fail"

# common tail: log mcause, drop every testbench source and return
irq_tail:
  pkt "slli t4, s2, 2"
  pkt "add t4, t4, s6"
  pkt nop, nop, nop, "sw s3, 0(t4)"
  pkt nop, nop, nop, "sw x0, 0(s1)"
  pkt nop, nop, nop, "mret"

# the level source stays pending until its sampled level drops
irq_level_tail:
  pkt "slli t4, s2, 2"
  pkt "add t4, t4, s6"
  pkt nop, nop, nop, "sw s3, 0(t4)"
  pkt nop, nop, nop, "sw x0, 0(s1)"
  li32 t4, DKD_SYS_BASE + DKD_SR_INTC_PEND_LO
irq_level_drop:
  pkt nop, nop, nop, "lw t3, 0(t4)"
  pkt "andi t3, t3, 1 << 6"
  pkt nop, nop, nop, "bne t3, x0, irq_level_drop"
  pkt nop, nop, nop, "mret"

# four packets per vector, codes 21 to 23 hold handlers
.macro vector_handler tail
  pkt "addi s2, s2, 1", nop, nop, "csrr s3, mcause"
  pkt nop, nop, nop, "csrr s4, mepc"
  pkt nop, nop, nop, "csrr s5, level"
  pkt nop, nop, nop, "jal x0, \tail"
.endm

  .balign 16
vector_table:
  pkt nop, nop, nop, "jal x0, dkd_unexpected_trap"
  .rept 3 + 4 * 20
  pkt_nop
  .endr
  vector_handler irq_tail
  vector_handler irq_level_tail
  vector_handler irq_tail

  trap_recorder
  test_end

  .data
  .balign 16
irq_order:
  .space 64
