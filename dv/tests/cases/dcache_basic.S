.include "dkd_test.inc"

  test_begin

# lines 8 KB apart share a set, so six of them evict dirty lines
.equ WAY_STRIDE, 0x2000

  .text
test_main:
  li32 s0, cached_data
  li32 s1, 0x600DF00D
  li32 s2, 0x0BADC0DE

# hit after the first miss, and the next word of the same line
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_eq a0, 0x11223344
  pkt nop, nop, nop, "lw a1, 4(s0)"
  check_eq a1, 0x55667788
  pkt nop, nop, nop, "lw a2, 60(s0)"
  check_eq a2, 0x99AABBCC

# store, forwarded and then from the cache
  pkt nop, nop, nop, "sw s1, 8(s0)"
  pkt nop, nop, nop, "lw a0, 8(s0)"
  check_reg a0, s1
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, 8(s0)"
  check_reg a0, s1

# byte and halfword stores merge into the cached word
  pkt nop, nop, nop, "sb s2, 12(s0)"
  pkt nop, nop, nop, "sh s2, 14(s0)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, 12(s0)"
  check_eq a0, 0xC0DE00DE
  pkt nop, nop, nop, "lbu a1, 12(s0)"
  check_eq a1, 0xDE
  pkt nop, nop, nop, "lh a2, 14(s0)"
  check_eq a2, 0xFFFFC0DE

# six lines of one set, each stored, then all read back after the evictions
  li32 s3, WAY_STRIDE
  pkt "addi t0, x0, 0", "addi t1, x0, 6"
  pkt "add t2, s0, x0"
# the store reads t0 after its increment, as the check loop compares
fill_loop:
  pkt "addi t0, t0, 1"
  pkt "add t2, t2, s3", nop, nop, "sw t0, 16(t2)"
  pkt nop, nop, nop, "bne t0, t1, fill_loop"
  pkt nop, nop, nop, "fence"
  pkt "addi t0, x0, 0"
  pkt "add t2, s0, x0"
check_loop:
  pkt "addi t0, t0, 1", nop, nop, "lw a0, 16(t2)"
  pkt "add t2, t2, s3", nop, nop, "bne a0, t0, fail_value"
  pkt nop, nop, nop, "bne t0, t1, check_loop"
  pkt nop, nop, nop, "lw a0, 8(s0)"
  check_reg a0, s1

# clean keeps the line, flush drops it and the refill brings the data back
  pkt nop, nop, nop, "dclean s0"
  pkt nop, nop, nop, "lw a0, 8(s0)"
  check_reg a0, s1
  pkt nop, nop, nop, "dflush s0"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, 8(s0)"
  check_reg a0, s1

# invalidate of a clean line, then the memory copy is read again
  pkt nop, nop, nop, "dclean s0"
  pkt nop, nop, nop, "dinval s0"
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_eq a0, 0x11223344

# lr.w and sc.w on a cacheable word
  pkt nop, nop, nop, "lr.w a0, (s0)"
  check_eq a0, 0x11223344
  pkt nop, nop, nop, "sc.w a1, s2, (s0)"
  check_eq a1, 0
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_reg a2, s2
  pkt nop, nop, nop, "sc.w a1, s1, (s0)"
  check_eq a1, 1

# the whole-cache operations
  pkt nop, nop, nop, "sw s1, 20(s0)"
  pkt nop, nop, nop, "dcleanall"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, 20(s0)"
  check_reg a0, s1
  pkt nop, nop, nop, "dflushall"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, 20(s0)"
  check_reg a0, s1
  pkt nop, nop, nop, "dinvalall"
  pkt nop, nop, nop, "lw a0, 20(s0)"
  check_reg a0, s1

  pkt nop, nop, nop, "jal x0, test_pass"
fail_value:
  pkt nop, nop, nop, "jal x0, test_fail"

  test_end

  .section .cached, "aw"
  .balign 64
cached_data:
  .word 0x11223344, 0x55667788, 0, 0, 0, 0, 0, 0
  .word 0, 0, 0, 0, 0, 0, 0, 0x99AABBCC
  .space 6 * 0x2000
