.include "dkd_test.inc"
.include "dkd_thread.inc"

  test_begin

# joins that complete at once: the own identifier, 0, a thread that has
# exited, identifiers never issued and a value past eight bits. A join that
# slept would hang the test
  .text
test_main:
  li32 s0, shared
  pkt nop, nop, nop, "csrr s1, tid"
  check_eq s1, 1
  li32 t1, DKD_SYS_BASE
  pkt nop, nop, nop, "lw t2, DKD_SR_CTX_TID(t1)"
  pkt "andi t2, t2, 0xFF"
  check_eq t2, 1

  pkt nop, nop, nop, "tjoin s1"
  pkt nop, nop, nop, "tjoin x0"

# a short thread, joined once it has exited and again later
  li32 t0, short
  pkt nop, nop, nop, "tcreate s2, t0, s0, 5"
  check_eq s2, 2
  pkt "addi t0, x0, 1"
  wait_word t0, 0, s0, 0x7E0
  wait_state 1, DKD_CTX_FREE, 0x7E1
  pkt nop, nop, nop, "tjoin s2"
  pkt "addi t3, x0, 200", "addi t4, x0, 255"
  pkt nop, nop, nop, "tjoin t3"
  pkt nop, nop, nop, "tjoin t4"
  li32 t3, 0x102
  pkt nop, nop, nop, "tjoin t3"
  pkt nop, nop, nop, "tjoin s2"

# identifiers continue after the last one issued
  li32 t0, short
  pkt nop, nop, nop, "tcreate s3, t0, s0, 5"
  check_eq s3, 3
  pkt nop, nop, nop, "tjoin s3"
  pkt nop, nop, nop, "tjoin s3"
  pkt nop, nop, nop, "jal x0, test_pass"

# records its identifier and that it ran, and checks its own join
short:
  pkt nop, nop, nop, "csrr t0, tid"
  pkt nop, nop, nop, "tjoin t0"
  pkt "addi t1, x0, 1", nop, nop, "sw t0, 4(a0)"
  pkt nop, nop, nop, "sw t1, 0(a0)"
  pkt nop, nop, nop, "texit"

  test_end

  .data
  .balign 16
shared:
  .word 0, 0, 0, 0
