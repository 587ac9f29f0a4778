.include "dkd_test.inc"
.include "dkd_thread.inc"

.equ ARGUMENT, 0x600DCAFE
.equ CHECKS, 48

  test_begin

# context 1 exits with its divide into a0 still in flight, the first time on
# an idle divider and the second time parked behind divides of the primary.
# The thread that the exit starts there from the queue must keep its argument
# in a0
  .text
test_main:
  li32 s0, flags
  li32 s1, divider
  li32 s2, holder
  li32 s3, successor
  li32 s4, ARGUMENT
  pkt "addi s5, x0, 1"

# holders keep contexts 2 and 3 busy until the end
  pkt nop, nop, nop, "tcreate s6, s1, s0, 2"
  pkt nop, nop, nop, "tcreate s7, s2, s0, 2"
  pkt nop, nop, nop, "tcreate s8, s2, s0, 2"
  pkt nop, nop, nop, "tcreate s9, s3, s4, 1"

# first round, the divider is idle
  pkt nop, nop, nop, "sw s5, 0(s0)"
  wait_word s5, 4, s0, 0x7E1
  pkt nop, nop, nop, "tjoin s9"
  load_check t0, 8, s0, ARGUMENT

# second round, the primary keeps the divider busy
  pkt nop, nop, nop, "sw x0, 4(s0)"
  pkt nop, nop, nop, "tcreate s6, s1, s0, 2"
  pkt nop, nop, nop, "tcreate s9, s3, s4, 1"
  pkt "addi t1, x0, 1000", "addi t2, x0, 7"
  pkt "addi t0, x0, 40"
  pkt nop, nop, nop, "sw s5, 0(s0)"
busy_divider:
  pkt "addi t0, t0, -1", nop, "div a0, t1, t2"
  pkt nop, nop, "div a1, t1, t2"
  pkt nop, nop, "div a2, t1, t2"
  pkt nop, nop, nop, "bne t0, x0, busy_divider"
  wait_word s5, 4, s0, 0x7E2
  pkt nop, nop, nop, "tjoin s9"
  load_check t0, 8, s0, ARGUMENT

# release the holders and join them
  pkt nop, nop, nop, "sw s5, 12(s0)"
  pkt nop, nop, nop, "tjoin s7"
  pkt nop, nop, nop, "tjoin s8"
  pkt nop, nop, nop, "jal x0, test_pass"

# waits for the go word, clears it, divides into a0 and exits at once
divider:
  pkt "addi t0, x0, 1"
  wait_word t0, 0, a0, 0x7E3
  pkt "lui t1, 0x12345", "addi t2, x0, 3"
  pkt nop, nop, nop, "sw x0, 0(a0)"
  pkt nop, nop, "div a0, t1, t2"
  pkt nop, nop, nop, "texit"

# starts in the context the divider left and watches a0
successor:
  li32 s2, ARGUMENT
  pkt "addi s0, x0, CHECKS"
watch:
  pkt "addi s0, s0, -1"
  pkt nop, nop, nop, "bne a0, s2, clobbered"
  pkt nop, nop, nop, "bne s0, x0, watch"
  li32 s1, flags
  pkt nop, nop, nop, "sw a0, 8(s1)"
  pkt "addi t0, x0, 1"
  pkt nop, nop, nop, "sw t0, 4(s1)"
  pkt nop, nop, nop, "texit"
clobbered:
  pkt "addi t5, x0, 0x7E4", nop, nop, "jal x0, test_fail"

holder:
  pkt "addi t0, x0, 1"
  wait_word t0, 12, a0, 0x7E5
  pkt nop, nop, nop, "texit"

  test_end

# go, successor done, successor's a0 and release
  .data
  .balign 16
flags:
  .word 0, 0, 0, 0
