.include "dkd_test.inc"
.include "dkd_thread.inc"

  test_begin

# fixed d-tcm words that the testbench reads back
.equ GRANULE, DKD_DTCM_BASE + 0x10000
.equ FLAG, DKD_DTCM_BASE + 0x1002C
.equ RESULTS, DKD_DTCM_BASE + 0x10100
.equ STEPS, 48
.equ PASSES, 2 * STEPS

# Each pass p starts a thread in context 1 that takes a reservation on word 0
# of the granule, and the primary stores to word 1 after a sled of p / 2
# empty packets. Word 1 and the flag are in other banks than word 0, so
# neither drain takes the bank from the lr.w, and the sweep moves the drain
# across the cycle of its bank read.
  .text
test_main:
  li32 s0, GRANULE
  li32 s1, FLAG
  li32 s2, lr_thread_even
  li32 s7, lr_thread_odd
  pkt "sub s7, s7, s2"
  li32 s3, RESULTS
  li32 s6, sled_end
  pkt "addi a1, x0, 0x11"
  pkt nop, nop, nop, "sw a1, 0(s0)"
  pkt nop, nop, nop, "sw a1, 4(s0)"
  pkt nop, nop, nop, "sw x0, 0(s1)"
  pkt "addi s5, x0, 0", "addi t2, x0, -1"
clear_results:
  pkt "slli t0, s5, 2"
  pkt "add t0, t0, s3"
  pkt "addi s5, s5, 1", nop, nop, "sw t2, 0(t0)"
  pkt "addi t1, x0, PASSES"
  pkt nop, nop, nop, "bne s5, t1, clear_results"
  pkt "addi s5, x0, 0", nop, nop, "fence"

sweep:
  pkt "srli t0, s5, 1", "andi t2, s5, 1"
  pkt "slli t0, t0, 4", "sub t2, x0, t2"
  pkt "sub t0, s6, t0", "and t2, t2, s7"
  pkt "add t2, t2, s2", "addi a0, s5, 1"
  pkt "addi a1, s5, 0x100"
  pkt nop, nop, nop, "tcreate s4, t2, a0, 2"
  pkt nop, nop, nop, "jalr x0, 0(t0)"
sled:
  .rept STEPS
  pkt_nop
  .endr
sled_end:
  pkt nop, nop, nop, "sw a1, 4(s0)"
  pkt nop, nop, nop, "sw a0, 0(s1)"
  pkt nop, nop, nop, "tjoin s4"
  pkt "addi s5, s5, 1", "addi t1, x0, PASSES"
  pkt nop, nop, nop, "bne s5, t1, sweep"

# every pass left its sc.w result, 0 or 1, in place of its initial value
  pkt "addi s5, x0, 0"
read_results:
  pkt "slli t0, s5, 2"
  pkt "add t0, t0, s3"
  pkt nop, nop, nop, "lw a2, 0(t0)"
  pkt "addi s5, s5, 1", "srli a2, a2, 1"
  check_eq a2, 0
  pkt "addi t1, x0, PASSES"
  pkt nop, nop, nop, "bne s5, t1, read_results"
  pkt nop, nop, nop, "jal x0, test_pass"

# a0 is the pass number plus 1. The packets before the lr.w put its bank read
# behind the primary's store of the first passes. The sc.w waits until that
# store has drained, so that it always comes after it
.macro lr_thread_body
  li32 t0, GRANULE
  .rept 16
  pkt "addi t2, t2, 1"
  .endr
  pkt nop, nop, nop, "lr.w t1, (t0)"
  li32 t2, FLAG
  wait_word a0, 0, t2, 0x7E1
  pkt "addi t1, t1, 1"
  pkt nop, nop, nop, "sc.w t3, t1, (t0)"
  li32 t4, RESULTS - 4
  pkt "slli t5, a0, 2"
  pkt "add t4, t4, t5"
  pkt nop, nop, nop, "sw t3, 0(t4)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "texit"
.endm

# Packets are fetched in aligned pairs, and the sled moves the store in steps
# of two cycles. The two copies of the thread start at either packet of a
# pair, which moves the lr.w by one cycle, so that every distance is swept
  .balign 32
lr_thread_even:
  lr_thread_body
  .balign 32
  pkt_nop
lr_thread_odd:
  lr_thread_body

  test_end
