.include "dkd_test.inc"

  test_begin

.equ DONE1, DKD_DEV_BASE + 0x2100

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

# a word store, a narrower or equal store into it in a packet that can split,
# then a load of the same word in the next packet
.macro store_load base, store, store_offset, load, load_offset
  pkt "add s2, s2, s4", "xor s3, s3, s2", nop, "sw s2, 0(\base)"
  pkt "add a4, a4, s3", "xor a5, a5, s2", "mul a6, s2, s3", "\store s3, \store_offset(\base)"
  pkt "addi a7, a7, 1", nop, nop, "\load a3, \load_offset(\base)"
.endm

.macro every_load base, store, store_offset
  .irp load_offset, 0, 1, 2, 3
  store_load \base, \store, \store_offset, lb, \load_offset
  store_load \base, \store, \store_offset, lbu, \load_offset
  .endr
  .irp load_offset, 0, 2
  store_load \base, \store, \store_offset, lh, \load_offset
  store_load \base, \store, \store_offset, lhu, \load_offset
  .endr
  store_load \base, \store, \store_offset, lw, 0
.endm

.macro every_store base
  .irp store_offset, 0, 1, 2, 3
  every_load \base, sb, \store_offset
  .endr
  .irp store_offset, 0, 2
  every_load \base, sh, \store_offset
  .endr
  every_load \base, sw, 0
.endm

.macro init_values
  li32 s2, 0x8091A2B3
  li32 s3, 0x5E6F7081
  li32 s4, 0x9E3779B9
  pkt "addi a4, x0, 0", "addi a5, x0, 0"
  pkt "addi a6, x0, 0", "addi a7, x0, 0"
.endm

  .text
test_main:
  li32 s1, primary_data
  init_values
  every_store s1
  every_store s1

  li32 s9, DONE1
  pkt "addi s8, x0, 1000"
wait_done:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, 0(s9)"
  pkt nop, nop, nop, "bne a0, x0, primary_done"
  pkt nop, nop, nop, "bne s8, x0, wait_done"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
primary_done:
  check_eq a0, 1
  pkt nop, nop, nop, "jal x0, test_pass"

ctx1_main:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s1, secondary_data
  init_values
  every_store s1
  every_store s1
  every_store s1
  pkt "addi a0, x0, 1", "lui s11, %hi(DONE1)"
  pkt "addi s11, s11, %lo(DONE1)"
  pkt nop, nop, nop, "sw a0, 0(s11)"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

  test_end

  .data
  .balign 16
primary_data:
  .word 0, 0, 0, 0
secondary_data:
  .word 0, 0, 0, 0
