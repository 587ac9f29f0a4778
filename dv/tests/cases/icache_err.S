.include "dkd_test.inc"

# run with +axi_error=80000000,8000000f: one beat of the line at 0x80000000
# gets SLVERR, so every fill of that line fails

  test_begin
  trap_recorder

.equ DONE1, DKD_DEV_BASE + 0x2100
.equ GO1, DKD_DEV_BASE + 0x2104

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

.macro call_far label
  li32 s0, \label
  pkt nop, nop, nop, "jalr ra, 0(s0)"
.endm

  .text
test_main:
  use_trap_recorder

# the packet of the failing beat, then another packet of its line, then the
# first again, since the line is never left valid
  trap_resume_at after_first
  call_far bad_first
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
after_first:
  trap_resume_at after_third
  call_far bad_third
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"
after_third:
  trap_resume_at after_again
  call_far bad_first
  pkt "addi t5, x0, 0x7E2", nop, nop, "jal x0, test_fail"
after_again:

# the next line is unaffected, and a jump from it into the failing line faults
# on the packet it jumps to
  pkt "addi a0, x0, 0"
  call_far good_line
  check_eq a0, 3
  trap_resume_at after_jump
  call_far jump_into_bad
  pkt "addi t5, x0, 0x7E3", nop, nop, "jal x0, test_fail"
after_jump:

  check_trap_count 4
  check_trap 1, CAUSE_INSN_FAULT, bad_first, bad_first
  check_trap 2, CAUSE_INSN_FAULT, bad_third, bad_third
  check_trap 3, CAUSE_INSN_FAULT, bad_first, bad_first
  check_trap 4, CAUSE_INSN_FAULT, bad_second, bad_second

# then context 1 takes the same fault while the primary waits
  li32 s9, GO1
  pkt "addi a0, x0, 1"
  pkt nop, nop, nop, "sw a0, 0(s9)"
  li32 s9, DONE1
  pkt "addi s8, x0, 2000"
wait_done:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, 0(s9)"
  pkt nop, nop, nop, "bne a0, x0, check_ctx1"
  pkt nop, nop, nop, "bne s8, x0, wait_done"
  pkt "addi t5, x0, 0x7E4", nop, nop, "jal x0, test_fail"
check_ctx1:
  check_eq a0, 1
  pkt nop, nop, nop, "jal x0, test_pass"

# context 1 records the trap in registers and checks it itself
ctx1_main:
  li32 t3, ctx1_trap
  pkt nop, nop, nop, "csrw mtvec, t3"
  li32 s9, GO1
ctx1_wait:
  pkt nop, nop, nop, "lw a0, 0(s9)"
  pkt nop, nop, nop, "beq a0, x0, ctx1_wait"
  pkt "addi s10, x0, 0", "addi s11, x0, 0"
  call_far bad_second
  pkt "addi a1, x0, 2", nop, nop, "jal x0, ctx1_report"
ctx1_trap:
  pkt nop, nop, nop, "csrr s10, mcause"
  pkt nop, nop, nop, "csrr s11, mtval"
  li32 t3, ctx1_after
  pkt nop, nop, nop, "csrw mepc, t3"
  pkt nop, nop, nop, "mret"
ctx1_after:
  li32 s0, bad_second
  pkt "addi a1, x0, 3", nop, nop, "bne s11, s0, ctx1_report"
  pkt "addi a1, x0, 4", "addi s0, x0, CAUSE_INSN_FAULT"
  pkt nop, nop, nop, "bne s10, s0, ctx1_report"
  pkt "addi a1, x0, 1"
ctx1_report:
  li32 s9, DONE1
  pkt nop, nop, nop, "sw a1, 0(s9)"
ctx1_end:
  pkt nop, nop, nop, "jal x0, ctx1_end"

  test_end

  .section .cached, "ax"
bad_first:
  pkt "addi a0, x0, 11"
bad_second:
  pkt "addi a0, x0, 12"
bad_third:
  pkt "addi a0, x0, 13"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
good_line:
  pkt "addi a0, a0, 1"
  pkt "addi a0, a0, 1"
  pkt "addi a0, a0, 1"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
jump_into_bad:
  pkt nop, nop, nop, "jal x0, bad_second"
