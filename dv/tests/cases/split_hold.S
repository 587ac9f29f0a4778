.include "dkd_test.inc"

  test_begin

.equ ROUNDS, 7
.equ HOLD_ITERS, 700
.equ FREE_ITERS, 100

# The testbench finds the phases and packets of this program by address, so
# they are placed at fixed offsets, with nops in the gaps
.macro pad_to addr
  .fill ((\addr) - (. - _start)) / 4, 4, 0x00000013
.endm

  .section .text.boot, "ax"

# primary: rounds of a hold loop that takes slot 3 in every packet, then a
# loop that leaves slot 3 free every other cycle
  pad_to 0x100
test_main:
  li32 s0, hold_data
  pkt "addi a0, x0, ROUNDS", "addi t0, x0, 0", "accclr acc0"
  pkt "addi t1, x0, 0", "addi t2, x0, 0", nop, "jal x0, round_start"

  pad_to 0x180
round_start:
  li32 s1, HOLD_ITERS
  pkt "addi s3, x0, FREE_ITERS", nop, nop, "jal x0, hold_loop"

# loads to banks 0 and 1 and a store to bank 3, none of them used later, so
# the loop issues a packet every cycle
  pad_to 0x200
hold_loop:
  pkt "addi t0, t0, 1", "addi t1, t1, 3", "dmac acc0, t0, t1", "lw a1, 0(s0)"
  pkt "addi t2, t2, 1", nop, nop, "lw a2, 4(s0)"
  pkt "addi s1, s1, -1", nop, nop, "sw t0, 12(s0)"
  pkt nop, nop, nop, "bne s1, x0, hold_loop"
  pkt nop, nop, nop, "jal x0, free_loop"

  pad_to 0x300
free_loop:
  pkt "addi s3, s3, -1"
  pkt nop, nop, nop, "bne s3, x0, free_loop"
  pkt "addi a0, a0, -1"
  pkt nop, nop, nop, "bne a0, x0, round_start"
  pkt nop, nop, nop, "jal x0, test_pass"

# context 1, started at 0x400 by the testbench. Every packet of its loop
# holds two alu operations and a mac-slot operation besides slot 3, so the
# packet that meets the hold loop is always partly issued
  pad_to 0x400
ctx1_main:
  li32 t0, ctx1_handler
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 t0, MIE_MEIE
  pkt nop, nop, nop, "csrw mie, t0"
  li32 s1, ctx1_data
  pkt "addi s2, x0, 1", "addi s3, x0, 2", "accclr acc1"
  pkt "addi s4, x0, 3", "addi s5, x0, 100", "accclr acc2"
  pkt "addi s6, x0, 1", "addi s7, x0, 0", "accclr acc3"
  pkt "addi s8, x0, 0", "addi s9, x0, 0", nop, "csrsi mstatus, MSTATUS_MIE"
  pkt "addi a2, x0, 0", "addi a3, x0, 0", nop, "jal x0, split_loop"

  pad_to 0x500
split_loop:
  pkt "addi s2, s2, 1", "addi s3, s3, 5", "dmac acc1, s2, s3", "sw s2, 0(s1)"
  pkt "addi s4, s4, 1", "addi s8, s8, 2", "dmac acc3, s4, s8", "lw a5, 0(s1)"
  pkt "addi s9, s9, 1", "addi s3, s3, -1", "dmul acc3, s9, s4", "jal x0, split_loop"

# a packet whose divide is in flight when the packet is dropped, reached by a
# debug write of the pc
  pad_to 0x580
divide_packet:
  pkt "addi s5, s5, 7", "addi s6, s6, 1", "div s7, s5, s6", "sw s5, 4(s1)"
  pkt "addi s9, s9, 1", "addi s8, s8, 1", "dmac acc1, s9, s8", "jal x0, split_loop"

# handler in direct mode: alu and mac operations, then mret
  pad_to 0x800
ctx1_handler:
  pkt "addi a2, a2, 1", "addi a3, a3, 3", "dmac acc2, a2, a3"
  pkt "addi a4, a2, 16", "addi a6, a3, 1"
  pkt nop, nop, nop, "mret"

  .data
  .balign 16
hold_data:
  .word 0x11, 0x22, 0x33, 0x44
ctx1_data:
  .word 0, 0, 0, 0

  test_end
