.include "dkd_test.inc"

# the primary runs from the i-tcm while three secondaries run code from the
# cacheable region: context 1 and context 2 share lines, context 3 runs lines
# of the same sets and invalidates the cache while the others miss

  test_begin

.equ DONE, DKD_DEV_BASE + 0x2100
.equ ROUNDS, 12

# contexts 1, 2 and 3 are started at 0x100, 0x200 and 0x300 by the testbench
  .section .text.boot, "ax"
  .balign 256
  li32 t3, ctx1_main
  pkt nop, nop, nop, "jalr x0, 0(t3)"
  .balign 256
  li32 t3, ctx2_main
  pkt nop, nop, nop, "jalr x0, 0(t3)"
  .balign 256
  li32 t3, ctx3_main
  pkt nop, nop, nop, "jalr x0, 0(t3)"
  .text

  .text
test_main:
  pkt "addi s2, x0, 0", "addi s3, x0, 1"
  li32 s9, DONE
  pkt "lui s8, 0x20"
wait_done:
  pkt "addi s2, s2, 3", "addi s8, s8, -1"
  pkt "xor s3, s3, s2", nop, nop, "beq s8, x0, timeout"
  pkt nop, nop, nop, "lw a1, 4(s9)"
  pkt nop, nop, nop, "lw a2, 8(s9)"
  pkt nop, nop, nop, "lw a3, 12(s9)"
  pkt nop, nop, nop, "beq a1, x0, wait_done"
  pkt nop, nop, nop, "beq a2, x0, wait_done"
  pkt nop, nop, nop, "beq a3, x0, wait_done"
  pkt nop, nop, nop, "jal x0, check"
timeout:
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
check:
  check_eq a1, ROUNDS * 1111
  check_eq a2, ROUNDS * 2222
  check_eq a3, ROUNDS * 3
  pkt nop, nop, nop, "jal x0, test_pass"

  test_end

  .section .cached, "ax"
# context 1: a loop over two lines calling a shared function
ctx1_main:
  li32 s9, DONE
  pkt "addi s2, x0, ROUNDS", "addi a0, x0, 0"
ctx1_loop:
  pkt "addi a0, a0, 11"
  pkt "addi a0, a0, 100"
  pkt nop, nop, nop, "jal ra, shared_add"
  pkt "addi s2, s2, -1"
  pkt nop, nop, nop, "bne s2, x0, ctx1_loop"
  pkt nop, nop, nop, "sw a0, 4(s9)"
ctx1_end:
  pkt nop, nop, nop, "jal x0, ctx1_end"

  .balign 64
# adds 1000 to a0
shared_add:
  pkt "addi a0, a0, 500"
  pkt "addi a0, a0, 500"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

  .balign 64
# context 2: the shared function and a line of its own
ctx2_main:
  li32 s9, DONE
  pkt "addi s2, x0, ROUNDS", "addi a0, x0, 0"
ctx2_loop:
  pkt "addi a0, a0, 222"
  pkt nop, nop, nop, "jal ra, shared_add"
  pkt nop, nop, nop, "jal ra, ctx2_far"
  pkt "addi s2, s2, -1"
  pkt nop, nop, nop, "bne s2, x0, ctx2_loop"
  pkt nop, nop, nop, "sw a0, 8(s9)"
ctx2_end:
  pkt nop, nop, nop, "jal x0, ctx2_end"

  .balign 0x800
ctx2_far:
  pkt "addi a0, a0, 1000"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

# context 3: lines in the sets of the others, 16 KB up, and an invalidation
# every round
  .balign 0x4000
ctx3_main:
  li32 s9, DONE
  pkt "addi s2, x0, ROUNDS", "addi a0, x0, 0"
ctx3_loop:
  pkt "addi a0, a0, 1"
  pkt nop, nop, nop, "jal ra, ctx3_far"
  pkt nop, nop, nop, "iinvalall"
  pkt "addi s2, s2, -1"
  pkt nop, nop, nop, "bne s2, x0, ctx3_loop"
  pkt nop, nop, nop, "sw a0, 12(s9)"
ctx3_end:
  pkt nop, nop, nop, "jal x0, ctx3_end"

  .balign 0x800
ctx3_far:
  pkt "addi a0, a0, 1"
  pkt "addi a0, a0, 1"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
