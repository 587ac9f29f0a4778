.include "dkd_test.inc"

# words of shared: 0 creator's value, 4 b's result, 8 a's result, 12 go for b,
# 16 the sleeper's result

.equ CFG_SRC0_CTX1, 1 | DKD_INTC_EN | (1 << DKD_INTC_TARGET_SHIFT)

  test_begin

  .text
test_main:
  use_trap_recorder
  li32 s0, shared
  li32 s1, chain_b
  li32 s2, chain_a
  li32 s3, setter

# the store in the packet before the create is what b reads first
  li32 t0, 0x1234
  pkt nop, nop, nop, "sw t0, 0(s0)"
  pkt nop, nop, nop, "tcreate s4, s1, s0, 4"
  pkt nop, nop, nop, "tcreate s5, s2, s4, 4"
  pkt nop, nop, nop, "tcreate s6, s3, s0, 4"
  check_eq s4, 2
  check_eq s5, 3
  check_eq s6, 4

# a sleeps in its join on b, so this join sleeps until a has exited
  pkt nop, nop, nop, "tjoin s5"
  pkt nop, nop, nop, "lw a2, 4(s0)"
  check_eq a2, 0x1235
  pkt nop, nop, nop, "lw a2, 8(s0)"
  check_eq a2, 0x1236
  pkt nop, nop, nop, "tjoin s6"
  li32 a6, DKD_SYS_BASE
  pkt nop, nop, nop, "lw a7, DKD_SR_CTX_TID(a6)"
  check_eq a7, 0x00000001

# a join on a thread asleep in wfi sleeps until that thread has exited
  li32 a5, DKD_SYS_BASE + DKD_SR_INTC_CFG0
  pkt "addi a4, x0, CFG_SRC0_CTX1"
  pkt nop, nop, nop, "sw a4, 0(a5)"
  li32 s1, sleeper
  li32 s3, irq_setter
  pkt nop, nop, nop, "tcreate s4, s1, s0, 0"
  pkt nop, nop, nop, "tcreate s5, s3, s0, 0"
  check_eq s4, 5
  check_eq s5, 6
  pkt nop, nop, nop, "tjoin s4"
  pkt nop, nop, nop, "lw a2, 16(s0)"
  check_eq a2, 0x77
  li32 a3, DKD_TB_IRQ_LO
  pkt nop, nop, nop, "sw x0, 0(a3)"
  pkt nop, nop, nop, "tjoin s5"
  pkt nop, nop, nop, "jal x0, test_pass"

# b: reads the creator's value, waits for go, stores in its last packets and
# exits with a divide in flight
chain_b:
  pkt nop, nop, nop, "lw t0, 0(a0)"
  pkt "addi t0, t0, 1"
wait_go:
  pkt nop, nop, nop, "lw t1, 12(a0)"
  pkt nop, nop, nop, "beq t1, x0, wait_go"
  pkt "addi t2, x0, 7", nop, "div t3, t0, t1", "sw t0, 4(a0)"
  pkt nop, nop, nop, "texit"

chain_a:
  li32 t2, shared
  pkt nop, nop, nop, "tjoin a0"
  pkt nop, nop, nop, "lw t0, 4(t2)"
  pkt "addi t0, t0, 1"
  pkt nop, nop, nop, "sw t0, 8(t2)"
  pkt nop, nop, nop, "texit"

setter:
  pkt "addi t0, x0, 200"
setter_loop:
  pkt "addi t0, t0, -1", nop, nop, "bne t0, x0, setter_loop"
  pkt "addi t1, x0, 1"
  pkt nop, nop, nop, "sw t1, 12(a0)"
  pkt nop, nop, nop, "texit"

# waits for source 0 with interrupts disabled, so the wake continues after wfi
sleeper:
  li32 t0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, t0"
  pkt nop, nop, nop, "wfi"
  pkt "addi t1, x0, 0x77"
  pkt nop, nop, nop, "sw t1, 16(a0)"
  pkt nop, nop, nop, "texit"

irq_setter:
  pkt "addi t0, x0, 300"
irq_setter_loop:
  pkt "addi t0, t0, -1", nop, nop, "bne t0, x0, irq_setter_loop"
  li32 t2, DKD_TB_IRQ_LO
  pkt "addi t1, x0, 1"
  pkt nop, nop, nop, "sw t1, 0(t2)"
  pkt nop, nop, nop, "texit"

  trap_recorder
  test_end

  .data
  .balign 16
shared:
  .space 32
