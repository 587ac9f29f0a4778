# cache-missing secondary: eight lines of one set per context in four ways, so
# every load misses and every store dirties a line that is evicted later, a
# device read on every pass and a line clean every sixteenth pass
  .text
miss_main:
  pkt nop, nop, nop, "csrr t0, mhartid"
  pkt "slli t0, t0, 6", "lui s0, 0x80000"
  pkt "add s0, s0, t0", "lui s1, %hi(DKD_DEV_BASE + 0x5000)"
  pkt "addi s1, s1, %lo(DKD_DEV_BASE + 0x5000)", "addi s3, x0, 0"
  pkt "add s1, s1, t0"

miss_loop:
  pkt "andi t1, s3, 7", "addi s3, s3, 1"
  pkt "slli t1, t1, 13", "andi s4, s3, 15"
  pkt "add t2, s0, t1"
  pkt nop, nop, nop, "lw t3, 0(t2)"
  pkt "addi t4, t3, 1", nop, nop, "lw a0, 0(s1)"
  pkt nop, nop, nop, "sw t4, 4(t2)"
  pkt nop, nop, nop, "bne s4, x0, miss_loop"
  pkt nop, nop, nop, "dclean t2"
  pkt nop, nop, nop, "jal x0, miss_loop"
