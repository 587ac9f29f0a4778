.include "dkd_test.inc"
.include "dkd_thread.inc"

.equ WAKE_SOURCE, 9
.equ WAKE_CFG, 1 | DKD_INTC_EDGE | DKD_INTC_EN | (1 << DKD_INTC_TARGET_SHIFT)
.equ DBG_CTRL1, DKD_SYS_BASE + DKD_SR_DBG_CTRL + 0x100

# a row of the table: ready, result, target id, joiner's copy, joiner done, go,
# id of the target's own target
.equ ROW_READY, 0
.equ ROW_RESULT, 4
.equ ROW_TARGET, 8
.equ ROW_COPY, 12
.equ ROW_DONE, 16
.equ ROW_GO, 20
.equ ROW_INNER, 24

# the joiner on context 2 sleeps, and still does a while later
.macro check_asleep row
  wait_state 2, DKD_CTX_JOIN, 0x7D0
  spin 200
  load_check t0, ROW_DONE, \row, 0
  wait_state 2, DKD_CTX_JOIN, 0x7D1
.endm

  test_begin

  .text
test_main:
  li32 s0, table
  li32 s1, joiner
  pkt "addi s11, x0, 1"

# target asleep in wfi on context 1, woken by an edge on WAKE_SOURCE
  li32 t1, DKD_SYS_BASE + DKD_SR_INTC_CFG0 + 4 * WAKE_SOURCE
  li32 t2, WAKE_CFG
  pkt nop, nop, nop, "sw t2, 0(t1)"
  li32 t0, wfi_target
  pkt nop, nop, nop, "tcreate s4, t0, s0, 1"
  pkt nop, nop, nop, "sw s4, ROW_TARGET(s0)"
  wait_word s11, ROW_READY, s0, 0x7E0
  wait_state 1, DKD_CTX_WFI, 0x7E1
  pkt nop, nop, nop, "tcreate s5, s1, s0, 1"
  check_asleep s0
  li32 t1, DKD_TB_IRQ_LO
  pkt "addi t2, x0, 1 << WAKE_SOURCE"
  pkt nop, nop, nop, "sw t2, 0(t1)"
  pkt nop, nop, nop, "sw x0, 0(t1)"
  pkt nop, nop, nop, "tjoin s5"
  load_check t0, ROW_COPY, s0, 0x5EED0001
  load_check t0, ROW_DONE, s0, 1

# target halted over the debug registers on context 1
  pkt "addi s2, s0, 32"
  li32 t0, loop_target
  pkt nop, nop, nop, "tcreate s4, t0, s2, 1"
  pkt nop, nop, nop, "sw s4, ROW_TARGET(s2)"
  wait_word s11, ROW_READY, s2, 0x7E2
  li32 s3, DBG_CTRL1
  pkt nop, nop, nop, "sw s11, 0(s3)"
  wait_state 1, DKD_CTX_HALT, 0x7E4
  pkt nop, nop, nop, "tcreate s5, s1, s2, 1"
  check_asleep s2
  li32 s3, DBG_CTRL1
  pkt "addi t0, x0, 2"
  pkt nop, nop, nop, "sw t0, 0(s3)"
  pkt nop, nop, nop, "sw s11, ROW_GO(s2)"
  pkt nop, nop, nop, "tjoin s5"
  load_check t0, ROW_COPY, s2, 0x5EED0002
  load_check t0, ROW_DONE, s2, 1

# target asleep in its own join on context 2, whose target loops on context 1
  pkt "addi s2, s0, 64", "addi s3, s0, 96"
  li32 t0, loop_target
  pkt nop, nop, nop, "tcreate s6, t0, s3, 1"
  pkt nop, nop, nop, "sw s6, ROW_INNER(s2)"
  wait_word s11, ROW_READY, s3, 0x7E5
  li32 t0, chain_target
  pkt nop, nop, nop, "tcreate s4, t0, s2, 1"
  pkt nop, nop, nop, "sw s4, ROW_TARGET(s2)"
  wait_state 2, DKD_CTX_JOIN, 0x7E6
  pkt nop, nop, nop, "tcreate s5, s1, s2, 1"
  spin 200
  load_check t0, ROW_DONE, s2, 0
  wait_state 3, DKD_CTX_JOIN, 0x7E7
  pkt nop, nop, nop, "sw s11, ROW_GO(s3)"
  pkt nop, nop, nop, "tjoin s5"
  load_check t0, ROW_COPY, s2, 0x5EED0003
  load_check t0, ROW_DONE, s2, 1
  pkt nop, nop, nop, "tjoin s4"
  pkt nop, nop, nop, "tjoin s6"
  pkt nop, nop, nop, "jal x0, test_pass"

# reads its target from the row, joins it and copies the target's result
joiner:
  pkt nop, nop, nop, "lw t0, ROW_TARGET(a0)"
  pkt nop, nop, nop, "tjoin t0"
  pkt nop, nop, nop, "lw t1, ROW_RESULT(a0)"
  pkt "addi t2, x0, 1", nop, nop, "sw t1, ROW_COPY(a0)"
  pkt nop, nop, nop, "sw t2, ROW_DONE(a0)"
  pkt nop, nop, nop, "texit"

# interrupts stay disabled, so the wake-up continues after the wfi and the
# edge is cleared by hand
wfi_target:
  pkt "addi t0, x0, 1"
  pkt nop, nop, nop, "sw t0, ROW_READY(a0)"
  pkt nop, nop, nop, "wfi"
  li32 t1, DKD_SYS_BASE + DKD_SR_INTC_PEND_LO
  pkt "addi t2, x0, 1 << WAKE_SOURCE"
  pkt nop, nop, nop, "sw t2, 0(t1)"
  li32 t3, 0x5EED0001
  pkt nop, nop, nop, "sw t3, ROW_RESULT(a0)"
  pkt nop, nop, nop, "texit"

loop_target:
  pkt "addi t0, x0, 1"
  pkt nop, nop, nop, "sw t0, ROW_READY(a0)"
  wait_word t0, ROW_GO, a0, 0x7E8
  li32 t3, 0x5EED0002
  pkt nop, nop, nop, "sw t3, ROW_RESULT(a0)"
  pkt nop, nop, nop, "texit"

chain_target:
  pkt nop, nop, nop, "lw t0, ROW_INNER(a0)"
  pkt nop, nop, nop, "tjoin t0"
  li32 t3, 0x5EED0003
  pkt nop, nop, nop, "sw t3, ROW_RESULT(a0)"
  pkt nop, nop, nop, "texit"

  test_end

  .data
  .balign 16
table:
  .space 128
