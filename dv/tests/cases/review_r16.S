.include "dkd_test.inc"

  test_begin

.equ DEVICE_WORD, DKD_DEV_BASE + 0x3000
.equ ACK1, DKD_DEV_BASE + 0x2100
.equ DBG_CTRL1, 0x2100
.equ ROUNDS, 12

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

# context 0 writes the device word, fences and sets the d-tcm flag while
# context 1 is halted
test_main:
  li32 s0, DKD_SYS_BASE + DBG_CTRL1
  li32 s1, flag_word
  li32 s2, DEVICE_WORD
  li32 s3, ACK1
  li32 s4, 0x0A000000
  pkt "addi s5, x0, 1", "addi s6, x0, ROUNDS + 1"
  pkt "addi a5, x0, 1", "addi a6, x0, 2"

round:
  pkt nop, nop, nop, "sw a5, 0(s0)"
  pkt "addi s8, x0, 1000"
wait_halted:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, 4(s0)"
  pkt "andi a0, a0, 1", nop, nop, "beq s8, x0, halt_timeout"
  pkt nop, nop, nop, "beq a0, x0, wait_halted"

  pkt "add a1, s4, s5"
  pkt nop, nop, nop, "sw a1, 0(s2)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "sw s5, 0(s1)"
  pkt nop, nop, nop, "sw a6, 0(s0)"

  pkt "addi s8, x0, 1000"
wait_ack:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, 0(s3)"
  pkt nop, nop, nop, "beq a0, s5, acked"
  pkt nop, nop, nop, "bne s8, x0, wait_ack"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
acked:
  pkt "addi s5, s5, 1"
  pkt nop, nop, nop, "bne s5, s6, round"
  pkt nop, nop, nop, "jal x0, test_pass"

halt_timeout:
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"

# context 1 waits for each flag value, then the device word must already
# hold the value written before the fence
ctx1_main:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s1, flag_word
  li32 s2, DEVICE_WORD
  li32 s3, ACK1
  li32 s4, 0x0A000000
  pkt "addi s5, x0, 1"
wait_flag:
  pkt nop, nop, nop, "lw a0, 0(s1)"
  pkt nop, nop, nop, "bne a0, s5, wait_flag"
  pkt "add a2, s4, s5", nop, nop, "lw a1, 0(s2)"
  pkt nop, nop, nop, "beq a1, a2, device_new"
  pkt "addi t5, x0, 0x7E2", nop, nop, "jal x0, test_fail"
device_new:
  pkt nop, nop, nop, "sw s5, 0(s3)"
  pkt "addi s5, s5, 1", nop, nop, "jal x0, wait_flag"

  test_end

  .data
  .balign 16
flag_word:
  .word 0
