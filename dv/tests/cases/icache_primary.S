.include "dkd_test.inc"

# call a function in the cacheable region through s0
.macro call_far label
  li32 s0, \label
  pkt nop, nop, nop, "jalr ra, 0(s0)"
.endm

  test_begin

  .text
test_main:
# first calls miss, second calls hit
  pkt "addi a0, x0, 0"
  call_far sum_loop
  check_eq a0, 5050
  pkt "addi a0, x0, 0"
  call_far sum_loop
  check_eq a0, 5050

# a call from cacheable code into cacheable code in another line and back
  call_far outer
  check_eq a1, 0x123

# three lines of one set, called in turn, so every call replaces a way
  pkt "addi s2, x0, 6", "addi a2, x0, 0"
set_loop:
  call_far conflict_0
  call_far conflict_1
  call_far conflict_2
  pkt "addi s2, s2, -1"
  pkt nop, nop, nop, "bne s2, x0, set_loop"
  check_eq a2, 6 * (1 + 2 + 4)

# a line that straddles a jump back into the i-tcm
  call_far to_itcm
  check_eq a3, 77

# the start address of the region itself
  call_far region_start
  check_eq a4, 0x55

  pkt nop, nop, nop, "jal x0, test_pass"

itcm_return:
  pkt "addi a3, a3, 70"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

  test_end

  .section .cached, "ax"
region_start:
  pkt "addi a4, x0, 0x55"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

# 1 + 2 + ... + 100 over a loop of two lines, with an empty packet inside
sum_loop:
  pkt "addi t0, x0, 1"
  pkt "addi t1, x0, 101"
sum_next:
  pkt "add a0, a0, t0"
  pkt_nop
  pkt "addi t0, t0, 1"
  pkt nop
  pkt nop, nop, nop, "blt t0, t1, sum_next"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

outer:
  pkt "addi sp, sp, -16"
  pkt nop, nop, nop, "sw ra, 0(sp)"
  pkt nop, nop, nop, "jal ra, inner"
  pkt "addi a1, a1, 0x23"
  pkt nop, nop, nop, "lw ra, 0(sp)"
  pkt "addi sp, sp, 16"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

  .balign 64
  pkt_nop
  pkt_nop
inner:
  pkt "addi a1, x0, 0x100"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

to_itcm:
  pkt "addi a3, x0, 7", "addi sp, sp, -16"
  pkt nop, nop, nop, "sw ra, 0(sp)"
  li32 t2, itcm_return
  pkt nop, nop, nop, "jalr ra, 0(t2)"
  pkt nop, nop, nop, "lw ra, 0(sp)"
  pkt "addi sp, sp, 16"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

# set 0 of the cache holds each of these in turn, 16 KB apart
  .balign 0x4000
conflict_0:
  pkt "addi a2, a2, 1"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
  .balign 0x4000
conflict_1:
  pkt "addi a2, a2, 2"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
  .balign 0x4000
conflict_2:
  pkt "addi a2, a2, 4"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
