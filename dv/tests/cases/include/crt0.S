.include "dkd_pkt.inc"

  .section .text.boot, "ax"

# traps land here because mtvec resets to 0, and qemu-riscv32 cannot write it
  .globl crt_trap
crt_trap:
  pkt nop, nop, nop, "jal x0, crt_trap"

  .globl _start
_start:
  pkt "lui sp, %hi(__stack_top)"
  pkt "addi sp, sp, %lo(__stack_top)"
  pkt nop, nop, nop, "jal ra, main"

# pass word is 1, a failure code from main becomes code * 16
  pkt "seqz t0, a0", "slli t1, a0, 4"
  pkt "or t1, t1, t0", "lui t2, %hi(DKD_TEST_END)"
  pkt "addi t2, t2, %lo(DKD_TEST_END)", "addi a7, x0, 93"
  pkt nop, nop, nop, "sw t1, 0(t2)"

# linux exit call ends qemu-riscv32, the dsp traps to crt_trap
  pkt nop, nop, nop, "ecall"
