.include "dkd_test.inc"

  test_begin

.equ DONE1, DKD_DEV_BASE + 0x2100

# testbench memory writes: a store to DMA_STRB writes DMA_DATA under those
# strobes to DMA_ADDR, and DMA_DONE counts the finished writes. a cacheable
# address is written in the memory behind the axi master
.equ DMA_ADDR, 0x7FFFFFD0
.equ DMA_DATA_OFFSET, 4
.equ DMA_STRB_OFFSET, 8
.equ DMA_DONE_OFFSET, 12

# addi a0, x0, n
.equ SET_A0, 0x00000513

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

.macro call_far label
  li32 s0, \label
  pkt nop, nop, nop, "jalr ra, 0(s0)"
.endm

# write the word addi a0, x0, value to the first operation at label, and wait
# until done counts writes
.macro patch label, value, writes
  li32 s1, DMA_ADDR
  li32 s2, \label
  li32 s3, SET_A0 | ((\value) << 20)
  pkt "addi s4, x0, 0xF", nop, nop, "sw s2, 0(s1)"
  pkt nop, nop, nop, "sw s3, DMA_DATA_OFFSET(s1)"
  pkt "addi s5, x0, \writes", nop, nop, "sw s4, DMA_STRB_OFFSET(s1)"
.Lwait\@:
  pkt nop, nop, nop, "lw a5, DMA_DONE_OFFSET(s1)"
  pkt nop, nop, nop, "bne a5, s5, .Lwait\@"
.endm

  .text
test_main:
# the old code is cached, then replaced in memory and invalidated
  call_far patched_p
  check_eq a0, 1
  call_far patched_p
  check_eq a0, 1
  patch patched_p, 2, 1
  pkt nop, nop, nop, "iinvalall"
  call_far patched_p
  check_eq a0, 2

# the same with fence.i, and with the rest of the line cached again first
  call_far neighbour_p
  patch patched_p, 3, 2
  pkt nop, nop, nop, "fence.i"
  call_far patched_p
  check_eq a0, 3

# an invalidation with no write in between changes nothing
  pkt nop, nop, nop, "iinvalall"
  call_far patched_p
  check_eq a0, 3

# let context 1 do the same, then check its results
  li32 s9, DONE1
  pkt "addi s8, x0, 2000"
wait_done:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, 0(s9)"
  pkt nop, nop, nop, "bne a0, x0, check_ctx1"
  pkt nop, nop, nop, "bne s8, x0, wait_done"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
check_ctx1:
  check_eq a0, 0x040506
  pkt nop, nop, nop, "jal x0, test_pass"

# context 1 patches its own function, after the primary's writes
ctx1_main:
  li32 s9, DONE1
  call_far patched_s
  pkt "addi s6, a0, 0"
  li32 s1, DMA_ADDR
  pkt "addi s5, x0, 2"
ctx1_wait_primary:
  pkt nop, nop, nop, "lw a5, DMA_DONE_OFFSET(s1)"
  pkt nop, nop, nop, "bne a5, s5, ctx1_wait_primary"
  patch patched_s, 5, 3
  pkt nop, nop, nop, "iinvalall"
  call_far patched_s
  pkt "slli s7, s6, 8"
  pkt "or s7, s7, a0"
  patch patched_s, 6, 4
  pkt nop, nop, nop, "fence.i"
  call_far patched_s
  pkt "slli s7, s7, 8"
  pkt "or s7, s7, a0"
  pkt nop, nop, nop, "sw s7, 0(s9)"
ctx1_end:
  pkt nop, nop, nop, "jal x0, ctx1_end"

  test_end

  .section .cached, "ax"
patched_p:
  pkt "addi a0, x0, 1"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
neighbour_p:
  pkt "addi a1, x0, 9"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

  .balign 64
patched_s:
  pkt "addi a0, x0, 4"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
