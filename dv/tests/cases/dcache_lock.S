.include "dkd_test.inc"

  test_begin

.equ ROUNDS, 20
.equ DONE1, DKD_DEV_BASE + 0x2200

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

# both contexts add to a cacheable counter under an lr/sc lock that shares
# its line, so the line and the reservation pass between them
test_main:
  li32 s0, lock_word
  li32 s3, DONE1
  pkt "addi s5, x0, ROUNDS", "addi s6, x0, 1"
  pkt nop, nop, nop, "jal ra, lock_rounds"

  pkt "addi s8, x0, 2000"
wait_done:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, 0(s3)"
  pkt nop, nop, nop, "bne a0, x0, both_done"
  pkt nop, nop, nop, "bne s8, x0, wait_done"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
both_done:
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a1, 4(s0)"
  check_eq a1, 2 * ROUNDS
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_eq a2, 0
  pkt nop, nop, nop, "jal x0, test_pass"

# s0 lock, s5 rounds, s6 the lock value; the counter sits beside the lock
lock_rounds:
acquire:
  pkt nop, nop, nop, "lr.w a0, (s0)"
  pkt nop, nop, nop, "bne a0, x0, acquire"
  pkt nop, nop, nop, "sc.w a1, s6, (s0)"
  pkt nop, nop, nop, "bne a1, x0, acquire"
  pkt nop, nop, nop, "lw a2, 4(s0)"
  pkt "addi a2, a2, 1"
  pkt nop, nop, nop, "sw a2, 4(s0)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "sw x0, 0(s0)"
  pkt "addi s5, s5, -1"
  pkt nop, nop, nop, "bne s5, x0, acquire"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

ctx1_main:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s0, lock_word
  li32 s3, DONE1
  pkt "addi s5, x0, ROUNDS", "addi s6, x0, 2"
  pkt nop, nop, nop, "jal ra, lock_rounds"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "sw s6, 0(s3)"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

  test_end

  .section .cached, "aw"
  .balign 64
lock_word:
  .word 0, 0
