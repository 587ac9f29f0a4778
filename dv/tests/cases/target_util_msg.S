# host messaging: a producer writes a 64-word ring and every eighth message
# reads back the one written four messages earlier
  .text
msg_main:
  li32 s0, msg_ring
  pkt "addi s1, x0, 0", "addi s2, x0, 0"
  pkt "addi s3, x0, 0", "addi s4, x0, 0"
  pkt "addi s5, x0, 0"

msg_loop:
  pkt "andi t0, s1, 252", "addi s1, s1, 4"
  pkt "add t1, s0, t0", "add t2, s2, s1"
  pkt "xori t3, t2, 0x55", "addi s2, s2, 7"
  pkt "andi t4, s1, 28", "addi s3, s3, 1", nop, "sw t3, 0(t1)"
  pkt nop, nop, nop, "bne t4, x0, msg_loop"
  pkt "addi t5, s1, -16"
  pkt "andi t5, t5, 252"
  pkt "add t5, s0, t5", "addi s4, s4, 1"
  pkt nop, nop, nop, "lw t6, 0(t5)"
  pkt "srli s6, s3, 2"
  pkt "add s5, s5, t6", nop, nop, "jal x0, msg_loop"

  .data
  .balign 256
msg_ring:
  .space 256
