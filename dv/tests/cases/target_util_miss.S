# cache-missing context: each pass stores to one line and loads another,
# each taken in turn from eight lines of a set of its own, so both miss and
# every victim is dirty. The device read follows the load. A context entered
# with a pass count in s5 ends the test after that many passes, with 0 it
# never stops
.equ MISS_DATA, 0x80100000

  .text
miss_main:
  pkt nop, nop, nop, "csrr t0, mhartid"
  pkt "slli t0, t0, 7", "lui s0, %hi(MISS_DATA)"
  pkt "add s0, s0, t0", "lui s1, %hi(DKD_DEV_BASE + 0x5000)"
  pkt "addi s1, s1, %lo(DKD_DEV_BASE + 0x5000)", "addi s3, x0, 0"
  pkt "add s1, s1, t0", "addi s2, s0, 64"
  li32 t0, miss_loop
  pkt nop, nop, nop, "jalr x0, 0(t0)"

# the three lines of the loop lie 16 KB apart in one set of the two-way
# i-cache, so the fetch misses on every line of every pass
  .section .cached, "ax"
  .balign 0x4000
miss_loop:
  pkt "andi t1, s3, 7", "addi s3, s3, 1"
  pkt "slli t1, t1, 13"
  pkt "add t2, s0, t1", "add a1, s2, t1"
  pkt nop, nop, nop, "jal x0, miss_access"

  .balign 0x4000
miss_access:
  pkt nop, nop, nop, "sw s3, 0(a1)"
  pkt nop, nop, nop, "lw t3, 0(t2)"
  pkt "addi t4, t3, 1", nop, nop, "lw a0, 0(s1)"
  pkt nop, nop, nop, "jal x0, miss_store"

  .balign 0x4000
miss_store:
  pkt nop, nop, nop, "sw t4, 4(t2)"
  pkt nop, nop, nop, "beq s3, s5, miss_end"
  pkt nop, nop, nop, "jal x0, miss_loop"
miss_end:
  li32 t0, test_pass
  pkt nop, nop, nop, "jalr x0, 0(t0)"

  .text
