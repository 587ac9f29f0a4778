.include "dkd_test.inc"

  test_begin

.equ WAY_STRIDE, 0x2000

# testbench memory-write registers
.equ DMA_ADDR, 0x7FFFFFD0
.equ DMA_DATA_OFFSET, 4
.equ DMA_STRB_OFFSET, 8
.equ DMA_DONE_OFFSET, 12

  .text
test_main:
  li32 s0, clean_line
  li32 s1, 0x600DF00D
  li32 s2, 0x0BADC0DE

# dirty line, then cleaned
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_eq a0, 0x11223344
  pkt nop, nop, nop, "sw s1, 0(s0)"
  pkt nop, nop, nop, "dclean s0"
  pkt nop, nop, nop, "fence"

# the write-back must reach memory before the testbench write below, or the
# write-back would overwrite it, so the program waits well past its response
  pkt "addi t0, x0, 0", "addi t1, x0, 200"
settle_loop:
  pkt "addi t0, t0, 1"
  pkt nop, nop, nop, "bne t0, t1, settle_loop"

# another master replaces the second word behind the clean line. the program
# never stores that word, so the model reads it from memory as the refill does
  li32 s3, DMA_ADDR
  pkt "addi s7, s0, 4"
  pkt "addi s4, x0, 0xF", nop, nop, "sw s7, 0(s3)"
  pkt nop, nop, nop, "sw s2, DMA_DATA_OFFSET(s3)"
  pkt "addi s5, x0, 1", nop, nop, "sw s4, DMA_STRB_OFFSET(s3)"
write_wait:
  pkt nop, nop, nop, "lw a5, DMA_DONE_OFFSET(s3)"
  pkt nop, nop, nop, "bne a5, s5, write_wait"

# eight lines of the same set evict the clean line, which must not be written
# back, so the refill brings the new word
  li32 s6, WAY_STRIDE
  pkt "add t2, s0, s6", "addi t0, x0, 0"
  pkt "addi t1, x0, 8"
evict_loop:
  pkt "addi t0, t0, 1", nop, nop, "lw a2, 0(t2)"
  pkt "add t2, t2, s6", nop, nop, "bne t0, t1, evict_loop"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_reg a0, s1
  pkt nop, nop, nop, "lw a1, 4(s0)"
  check_reg a1, s2

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end

  .section .cached, "aw"
  .balign 64
clean_line:
  .word 0x11223344, 0x55667788
  .space 9 * 0x2000
