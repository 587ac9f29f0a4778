.include "dkd_test.inc"
.include "dkd_thread.inc"

# a request to the host at HOST_REQ holds sequence << 8 | action << 4 | context
.equ HOST_REQ, DKD_DEV_BASE + 0x0F00
.equ HOST_HALT, 1
.equ HOST_RESUME, 2

# a row: ready, value, result, target id, joiner's copy, joiner done, go
.equ ROW_READY, 0
.equ ROW_VALUE, 4
.equ ROW_RESULT, 8
.equ ROW_TARGET, 12
.equ ROW_COPY, 16
.equ ROW_DONE, 20
.equ ROW_GO, 24

.macro host_request sequence, action, ctx
  li32 t1, HOST_REQ
  li32 t2, (\sequence << 8) | (\action << 4) | \ctx
  pkt nop, nop, nop, "sw t2, 0(t1)"
.endm

# the joiner on context 2 sleeps, and still does a while later
.macro check_asleep row
  wait_state 2, DKD_CTX_JOIN, 0x7D0
  spin 200
  load_check t0, ROW_DONE, \row, 0
  wait_state 2, DKD_CTX_JOIN, 0x7D1
.endm

  test_begin

  .text
test_main:
  li32 s0, table
  li32 s1, joiner
  li32 s2, target
  pkt "addi s11, x0, 1"

# target halted by the host before the join
  pkt nop, nop, nop, "tcreate s4, s2, s0, 1"
  pkt nop, nop, nop, "sw s4, ROW_TARGET(s0)"
  wait_word s11, ROW_READY, s0, 0x7E0
  host_request 1, HOST_HALT, 1
  wait_state 1, DKD_CTX_HALT, 0x7E1
  pkt nop, nop, nop, "tcreate s5, s1, s0, 1"
  check_asleep s0
  wait_state 1, DKD_CTX_HALT, 0x7E2
  pkt nop, nop, nop, "sw s11, ROW_GO(s0)"
  host_request 2, HOST_RESUME, 1
  pkt nop, nop, nop, "tjoin s5"
  load_check t0, ROW_COPY, s0, 0x5EED0001
  load_check t0, ROW_DONE, s0, 1
  pkt nop, nop, nop, "tjoin s4"

# joiner asleep first, then the target and the joiner halted, the joiner
# resumed while its target is still halted and the target last
  pkt "addi s3, s0, 32"
  pkt nop, nop, nop, "tcreate s4, s2, s3, 1"
  pkt nop, nop, nop, "sw s4, ROW_TARGET(s3)"
  wait_word s11, ROW_READY, s3, 0x7E3
  pkt nop, nop, nop, "tcreate s5, s1, s3, 1"
  check_asleep s3
  host_request 3, HOST_HALT, 1
  wait_state 1, DKD_CTX_HALT, 0x7E4
  host_request 4, HOST_HALT, 2
  wait_state 2, DKD_CTX_HALT, 0x7E5
  spin 100
  load_check t0, ROW_DONE, s3, 0
  host_request 5, HOST_RESUME, 2
  check_asleep s3
  wait_state 1, DKD_CTX_HALT, 0x7E6
  pkt nop, nop, nop, "sw s11, ROW_GO(s3)"
  host_request 6, HOST_RESUME, 1
  pkt nop, nop, nop, "tjoin s5"
  load_check t0, ROW_COPY, s3, 0x5EED0002
  load_check t0, ROW_DONE, s3, 1
  pkt nop, nop, nop, "tjoin s4"
  wait_state 1, DKD_CTX_FREE, 0x7E7
  wait_state 2, DKD_CTX_FREE, 0x7E8
  pkt nop, nop, nop, "jal x0, test_pass"

# reads its target from the row, joins it and copies the target's result
joiner:
  pkt nop, nop, nop, "lw t0, ROW_TARGET(a0)"
  pkt nop, nop, nop, "tjoin t0"
  pkt nop, nop, nop, "lw t1, ROW_RESULT(a0)"
  pkt "addi t2, x0, 1", nop, nop, "sw t1, ROW_COPY(a0)"
  pkt nop, nop, nop, "sw t2, ROW_DONE(a0)"
  pkt nop, nop, nop, "texit"

# spins on the go word, then leaves the row's value in the packet before its exit
target:
  pkt "addi t0, x0, 1"
  pkt nop, nop, nop, "sw t0, ROW_READY(a0)"
  wait_word t0, ROW_GO, a0, 0x7E9
  pkt nop, nop, nop, "lw t3, ROW_VALUE(a0)"
  pkt nop, nop, nop, "sw t3, ROW_RESULT(a0)"
  pkt nop, nop, nop, "texit"

  test_end

  .data
  .balign 16
table:
  .word 0, 0x5EED0001, 0, 0, 0, 0, 0, 0
  .word 0, 0x5EED0002, 0, 0, 0, 0, 0, 0
