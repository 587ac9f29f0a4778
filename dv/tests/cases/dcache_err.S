.include "dkd_test.inc"

  test_begin

.set traps_seen, 0

.macro expect_trap cause, epc, tval
  .set traps_seen, traps_seen + 1
  check_trap_count traps_seen
  check_trap traps_seen, \cause, \epc, \tval
.endm

# the testbench answers reads of the first line of the cacheable region
# with an error
  .text
test_main:
  use_trap_recorder
  li32 s0, err_line
  li32 s1, DKD_SYS_BASE
  li32 s2, good_line
  li32 s3, 0x600DF00D

# a load whose refill fails traps, and the line stays invalid
  pkt "addi a0, x0, 5"
err_load:
  pkt nop, nop, nop, "lw a0, 8(s0)"
  expect_trap CAUSE_LOAD_FAULT, err_load, err_line + 8
  check_eq a0, 5
err_load_again:
  pkt nop, nop, nop, "lw a1, 4(s0)"
  expect_trap CAUSE_LOAD_FAULT, err_load_again, err_line + 4

# a store whose refill fails is dropped and reported as a bus write error
  pkt nop, nop, nop, "sw s3, 12(s0)"
  pkt nop, nop, nop, "fence"
  pkt "addi s8, x0, 200"
wait_err:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, DKD_SR_BUSERR(s1)"
  pkt nop, nop, nop, "bne a0, x0, got_err"
  pkt nop, nop, nop, "bne s8, x0, wait_err"
  pkt nop, nop, nop, "jal x0, test_fail"
got_err:
  check_eq a0, 1
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR_ADDR(s1)"
  check_eq a0, err_line + 12
  pkt "addi a1, x0, 1"
  pkt nop, nop, nop, "sw a1, DKD_SR_BUSERR(s1)"

# other lines are unaffected
  pkt nop, nop, nop, "sw s3, 0(s2)"
  pkt nop, nop, nop, "lw a2, 0(s2)"
  check_reg a2, s3
  check_trap_count traps_seen
  pkt nop, nop, nop, "jal x0, test_pass"

  trap_recorder
  test_end

  .section .cached, "aw"
  .balign 64
err_line:
  .space 64
good_line:
  .space 64
