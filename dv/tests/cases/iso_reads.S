.include "dkd_test.inc"

  test_begin

.equ PASSES, 400
.equ PRIMARY_DEVICE, DKD_DEV_BASE + 0x6000

# the testbench starts contexts 1, 2 and 3 at 0x100, 0x200 and 0x300, where
# they miss in both caches and read devices for as long as the test runs,
# context 3 mostly reading devices. The primary runs from the tcms and reads
# one device word a pass, which the testbench answers at a fixed latency on
# read id 6
  .section .text.boot, "ax"
  .balign 256
  pkt "addi s5, x0, 0", nop, nop, "jal x0, miss_main"
  .balign 256
  pkt "addi s5, x0, 0", nop, nop, "jal x0, miss_main"
  .balign 256
  pkt nop, nop, nop, "jal x0, reads_main"

  .text
test_main:
  li32 s0, primary_data
  li32 s1, PRIMARY_DEVICE
  li32 s3, PASSES
  pkt "addi s2, x0, 0", "addi a2, x0, 0"
primary_loop:
  pkt "addi s2, s2, 1", "add a2, a2, s2", "mul a3, s2, s2", "lw a0, 0(s1)"
  pkt "add a4, a0, a2", "xor a5, a5, a3", nop, "sw a3, 0(s0)"
  pkt "addi a6, a6, 3", nop, nop, "lw a7, 4(s0)"
  pkt "add a4, a4, a7", nop, nop, "sw a4, 8(s0)"
  pkt nop, nop, nop, "bne s2, s3, primary_loop"
  pkt nop, nop, nop, "jal x0, test_pass"

#include "target_util_miss.S"

# two device reads and a store that misses in the d-cache each pass, from two
# lines of the i-cache set that miss_loop takes
reads_main:
  pkt nop, nop, nop, "csrr t0, mhartid"
  pkt "slli t0, t0, 7", "lui s0, %hi(MISS_DATA)"
  pkt "add s0, s0, t0", "lui s1, %hi(DKD_DEV_BASE + 0x5000)"
  pkt "addi s1, s1, %lo(DKD_DEV_BASE + 0x5000)", "addi s3, x0, 0"
  pkt "add s1, s1, t0"
  li32 t0, reads_loop
  pkt nop, nop, nop, "jalr x0, 0(t0)"

  .section .cached, "ax"
  .balign 0x4000
reads_loop:
  pkt "andi t1, s3, 7", "addi s3, s3, 1", nop, "lw a0, 0(s1)"
  pkt "slli t1, t1, 13"
  pkt "add a1, s0, t1"
  pkt nop, nop, nop, "jal x0, reads_store"

  .balign 0x4000
reads_store:
  pkt nop, nop, nop, "sw s3, 0(a1)"
  pkt nop, nop, nop, "lw a2, 4(s1)"
  pkt nop, nop, nop, "jal x0, reads_loop"

  .text

  test_end

  .data
  .balign 16
primary_data:
  .word 0x11, 0x22, 0x33, 0x44
