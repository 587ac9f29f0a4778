# harq bookkeeping: walk a 16-entry table, bump odd entries and retire even
# ones, so the branch changes direction with the table contents
  .text
harq_main:
  li32 s0, harq_table
  pkt "addi s1, x0, 0", "addi s2, x0, 0"
  pkt "addi s3, x0, 0", "addi s4, x0, 0"
  pkt "addi s5, x0, 0", "addi s6, x0, 0"
  pkt "addi s7, x0, 0", "addi s8, x0, 0"
  pkt "addi s9, x0, 0"

harq_loop:
  pkt "andi t0, s1, 60", "addi s1, s1, 4"
  pkt "add t1, s0, t0", "addi s3, s3, 1"
  pkt "addi s4, s4, 3", nop, nop, "lw t2, 0(t1)"
  pkt "andi t3, s1, 12", "xor s5, s5, s4"
  pkt "andi t4, t2, 1", "addi t2, t2, 2"
  pkt "addi s2, s2, 1", nop, nop, "beq t4, x0, harq_even"
  pkt "addi t2, t2, -1", "addi s6, s6, 1", nop, "jal x0, harq_store"
harq_even:
  pkt "slli t5, t2, 1", "or s7, s7, t2"
harq_store:
  pkt "addi s8, s8, 1", nop, nop, "sw t2, 0(t1)"
  pkt "add s9, s9, t2", nop, nop, "bne t3, x0, harq_loop"
  pkt "xor s9, s9, s3", nop, nop, "jal x0, harq_loop"

  .data
  .balign 64
harq_table:
  .word 1, 2, 3, 4, 6, 9, 12, 15, 16, 17, 20, 23, 24, 26, 29, 30
