.include "dkd_test.inc"

  test_begin

.equ DONE1, DKD_DEV_BASE + 0x2100
.equ STORES, 200
.equ KICKS, 24
.equ DMA_PATTERN, 0xC3B2A100
.equ DMA_STROBES, 0xE

# testbench dma requests: a store to DMA_STRB starts a one-word write of
# DMA_DATA under those strobes to DMA_ADDR through the axi slave port, and
# DMA_DONE counts the writes that have had their response
.equ DMA_ADDR, 0x7FFFFFD0
.equ DMA_DATA_OFFSET, 4
.equ DMA_STRB_OFFSET, 8
.equ DMA_DONE_OFFSET, 12

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

# loads of the shared word's bank but never of the word itself, every cycle,
# so the secondary byte stores and the dma writes of that word are overtaken
# between read and write
.macro strided_loads
  pkt nop, nop, nop, "lw a0, 16(s2)"
  pkt nop, nop, nop, "lw a1, 32(s2)"
  pkt nop, nop, nop, "lw a2, 48(s2)"
  pkt nop, nop, nop, "lw a3, 64(s2)"
  pkt nop, nop, nop, "lw a0, 80(s2)"
  pkt nop, nop, nop, "lw a1, 96(s2)"
  pkt nop, nop, nop, "lw a2, 112(s2)"
  pkt nop, nop, nop, "lw a3, 128(s2)"
.endm

  .text
test_main:
  li32 s1, DMA_ADDR
  li32 s2, shared_word
  li32 s3, DMA_PATTERN
  li32 s9, DONE1
  pkt "addi s4, x0, DMA_STROBES", "addi s5, x0, 0"
  pkt "addi s6, x0, KICKS"
  pkt nop, nop, nop, "sw s2, 0(s1)"
  pkt nop, nop, nop, "sw s3, DMA_DATA_OFFSET(s1)"

kick:
  pkt "addi s5, s5, 1", nop, nop, "sw s4, DMA_STRB_OFFSET(s1)"
  strided_loads
  strided_loads
  strided_loads
  pkt nop, nop, nop, "bne s5, s6, kick"

  pkt "addi s8, x0, 1000"
wait_dma:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, DMA_DONE_OFFSET(s1)"
  pkt nop, nop, nop, "beq a0, s6, wait_secondary"
  strided_loads
  pkt nop, nop, nop, "bne s8, x0, wait_dma"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

wait_secondary:
  pkt "addi s8, x0, 1000"
wait_done:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, 0(s9)"
  pkt nop, nop, nop, "bne a0, x0, check_word"
  strided_loads
  pkt nop, nop, nop, "bne s8, x0, wait_done"
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"

# the last byte store and every dma byte are in the word
check_word:
  pkt nop, nop, nop, "lw a0, 0(s2)"
  check_eq a0, DMA_PATTERN | (STORES & 0xFF)
  pkt nop, nop, nop, "jal x0, test_pass"

# byte stores to byte 0 of the shared word, one per packet
ctx1_main:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s2, shared_word
  li32 s3, STORES
  pkt "addi s4, x0, 0"
byte_store:
  pkt "addi s4, s4, 1"
  pkt nop, nop, nop, "sb s4, 0(s2)"
  pkt nop, nop, nop, "bne s4, s3, byte_store"
  pkt "addi a0, x0, 1", "lui s11, %hi(DONE1)"
  pkt "addi s11, s11, %lo(DONE1)"
  pkt nop, nop, nop, "sw a0, 0(s11)"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

  test_end

  .data
  .balign 16
shared_word:
  .word 0, 0x11111111, 0x22222222, 0x33333333
  .rept 8
  .word 0x44444444, 0x55555555, 0x66666666, 0x77777777
  .endr
