# statistics: running sum and a maximum that restarts every eight samples
  .text
stats_main:
  li32 s0, stats_samples
  pkt "addi s1, x0, 0", "addi s2, x0, 0"
  pkt "addi s3, x0, 0", "addi s4, x0, 0"
  pkt "addi s5, x0, 0", "addi s6, x0, 0"
  pkt "addi s7, x0, 0"

stats_loop:
  pkt "andi t0, s1, 124", "addi s1, s1, 4"
  pkt "add t1, s0, t0", "addi s2, s2, 1"
  pkt nop, nop, nop, "lw t2, 0(t1)"
  pkt "addi s3, s3, 1", "slli t6, s2, 3"
  pkt "add s4, s4, t2", "sub t3, t2, s5"
  pkt "addi t6, t6, 1", nop, nop, "blt t3, x0, stats_below"
  pkt "addi s5, t2, 0", nop, nop, "sw t2, 128(s0)"
stats_below:
  pkt "andi t4, s2, 7", "srli t5, s4, 4"
  pkt nop, nop, nop, "bne t4, x0, stats_loop"
  pkt "addi s6, s6, 1", "addi s5, x0, 0", nop, "sw s4, 132(s0)"
  pkt "xor s7, s7, t5", nop, nop, "jal x0, stats_loop"

  .data
  .balign 256
stats_samples:
  .word 5, 90, 13, 7, 200, 3, 150, 151, 8, 1, 99, 98, 97, 300, 2, 40
  .word 41, 6, 500, 12, 11, 10, 9, 600, 7, 70, 700, 4, 3, 800, 1, 0
  .word 0, 0
