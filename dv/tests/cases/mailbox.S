.include "dkd_test.inc"

.equ ROUNDS, 40
.equ POLLS, 0x8000

# mailbox of context c at mailboxes + 64 * c: request sequence and three
# payload words, then the reply sequence and reply word 32 bytes further on
.equ REQ_SEQ, 0
.equ REQ_DATA, 4
.equ RSP_SEQ, 32
.equ RSP_DATA, 36

  .section .text.boot, "ax"
  .globl _start
_start:
  pkt nop, nop, nop, "jal x0, primary_main"
  pkt nop, nop, nop, "jal x0, secondary_main"
  pkt nop, nop, nop, "jal x0, secondary_main"
  pkt nop, nop, nop, "jal x0, secondary_main"

unexpected_trap:
  pkt nop, nop, nop, "csrr t5, mcause"
  pkt "addi t5, t5, 0x700"
  pkt nop, nop, nop, "jal x0, test_fail"

  .text

# payload of round s1 for context s3 in a0, a2 and a3
.macro payload
  pkt "slli a0, s1, 8", "slli a1, s3, 4"
  pkt "add a0, a0, a1", "addi a2, s1, 7"
  pkt "xor a3, a0, a2"
.endm

primary_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s0, mailboxes
  li32 s6, POLLS
  pkt "addi s1, x0, 1", "addi s2, x0, ROUNDS + 1"

round:
  pkt "addi s3, x0, 1", "addi s4, s0, 64"
send:
  payload
  pkt nop, nop, nop, "sw a0, REQ_DATA(s4)"
  pkt nop, nop, nop, "sw a2, REQ_DATA + 4(s4)"
  pkt nop, nop, nop, "sw a3, REQ_DATA + 8(s4)"
  pkt nop, nop, nop, "sw s1, REQ_SEQ(s4)"

# the own stores are seen at once, drained or not
  pkt nop, nop, nop, "lw a5, REQ_DATA + 8(s4)"
  check_reg a5, a3
  pkt nop, nop, nop, "lw a5, REQ_SEQ(s4)"
  check_reg a5, s1
  pkt "addi s3, s3, 1", "addi s4, s4, 64", nop, nop
  pkt "addi a4, x0, 4"
  pkt nop, nop, nop, "bne s3, a4, send"

  pkt "addi s3, x0, 1", "addi s4, s0, 64"
receive:
  pkt "addi s5, x0, 0"
# the primary leaves slot 3 free in most cycles of its wait
wait_reply:
  pkt "addi s5, s5, 1"
  pkt "addi a4, s5, 0"
  pkt "addi a4, a4, 1"
  pkt nop, nop, nop, "lw a5, RSP_SEQ(s4)"
  pkt nop, nop, nop, "beq s5, s6, primary_timeout"
  pkt nop, nop, nop, "bne a5, s1, wait_reply"
  pkt nop, nop, nop, "lw a6, RSP_DATA(s4)"
  payload
  pkt "add a1, a0, a2", "slli a4, s3, 16"
  pkt "add a1, a1, a3"
  pkt "xor a1, a1, a4"
  check_reg a6, a1
  pkt "addi s3, s3, 1", "addi s4, s4, 64"
  pkt "addi a4, x0, 4"
  pkt nop, nop, nop, "bne s3, a4, receive"

  pkt "addi s1, s1, 1"
  pkt nop, nop, nop, "bne s1, s2, round"
  pkt nop, nop, nop, "jal x0, test_pass"

primary_timeout:
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

# each secondary answers every request of its mailbox with the payload sum
# and its context number in the upper half
secondary_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  pkt nop, nop, nop, "csrr s3, mhartid"
  li32 s0, mailboxes
  li32 s6, POLLS
  pkt "slli a0, s3, 6", "addi s1, x0, 1"
  pkt "add s4, s0, a0", "addi s2, x0, ROUNDS + 1"
  pkt "slli s7, s3, 16"

serve:
  pkt "addi s5, x0, 0"
wait_request:
  pkt "addi s5, s5, 1", nop, nop, "lw a5, REQ_SEQ(s4)"
  pkt nop, nop, nop, "beq s5, s6, secondary_timeout"
  pkt nop, nop, nop, "bne a5, s1, wait_request"
  pkt nop, nop, nop, "lw a0, REQ_DATA(s4)"
  pkt nop, nop, nop, "lw a2, REQ_DATA + 4(s4)"
  pkt nop, nop, nop, "lw a3, REQ_DATA + 8(s4)"
  pkt "add a1, a0, a2"
  pkt "add a1, a1, a3"
  pkt "xor a1, a1, s7"
  pkt nop, nop, nop, "sw a1, RSP_DATA(s4)"
  pkt nop, nop, nop, "sw s1, RSP_SEQ(s4)"
  pkt nop, nop, nop, "lw a5, RSP_DATA(s4)"
  check_reg a5, a1
  pkt "addi s1, s1, 1"
  pkt nop, nop, nop, "bne s1, s2, serve"
secondary_idle:
  pkt nop, nop, nop, "jal x0, secondary_idle"

secondary_timeout:
  pkt "addi t5, s3, 0x7E0", nop, nop, "jal x0, test_fail"

  test_end

  .data
  .balign 64
mailboxes:
  .space 64 * 4
