.include "dkd_test.inc"

# Contexts 0 to 2 take a cacheable spin lock with LR.W and SC.W SECTIONS
# times each and add 1 and 3 to two shared words of another line inside it.
# Context 3 loads five other lines of the lock's set, so the lock's line is
# evicted and refilled all through the run. Context 0 then checks both words
# and that no context saw the first word at a value that another saw too.

.equ LOCK, 0x800B0000
.equ SHARED, 0x800B0040
.equ SET_STRIDE, 0x2000
.equ SECTIONS, 40
.equ HOLDERS, 3
.equ TOTAL, HOLDERS * SECTIONS
.equ LOG_STRIDE, 256

  .section .text.boot, "ax"
  .globl _start
_start:
  pkt nop, nop, nop, "jal x0, holder_main"
  pkt nop, nop, nop, "jal x0, holder_main"
  pkt nop, nop, nop, "jal x0, holder_main"
  pkt nop, nop, nop, "jal x0, evict_main"

unexpected_trap:
  pkt nop, nop, nop, "csrr t5, mcause"
  pkt "addi t5, t5, 0x700"
  pkt nop, nop, nop, "jal x0, test_fail"

  .text

holder_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  pkt nop, nop, nop, "csrr s3, mhartid"
  li32 t4, LOCK
  li32 s0, SHARED
  li32 s2, section_log
  li32 s4, done_flags
  pkt "addi s1, x0, SECTIONS", "slli a0, s3, 8"
  pkt "add s2, s2, a0", "slli a1, s3, 2"
  pkt "add s4, s4, a1", "addi s7, s3, 1"
  pkt "slli s8, s3, 1"

take:
  pkt nop, nop, nop, "lr.w t0, (t4)"
  pkt nop, nop, nop, "bne t0, x0, take"
  pkt nop, nop, nop, "sc.w t1, s7, (t4)"
  pkt nop, nop, nop, "bne t1, x0, take"

  pkt nop, nop, nop, "lw a2, 0(s0)"
  pkt nop, nop, nop, "lw a3, 4(s0)"
  pkt "addi a4, a2, 1"
  pkt "addi a5, a3, 3", nop, nop, "sw a4, 0(s0)"
  pkt nop, nop, nop, "sw a5, 4(s0)"
  pkt nop, nop, nop, "sw x0, 0(t4)"

# log the first word as found, then a pause that differs between contexts
  pkt "addi s1, s1, -1", "addi a6, s8, 1", nop, "sw a2, 0(s2)"
  pkt "addi s2, s2, 4"
pause:
  pkt "addi a6, a6, -1"
  pkt nop, nop, nop, "bne a6, x0, pause"
  pkt nop, nop, nop, "bne s1, x0, take"

  pkt "addi a0, x0, 1", nop, nop, "fence"
  pkt nop, nop, nop, "sw a0, 0(s4)"
  pkt nop, nop, nop, "beq s3, x0, check_main"
holder_idle:
  pkt nop, nop, nop, "jal x0, holder_idle"

evict_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s0, LOCK + SET_STRIDE
  li32 s1, LOCK + 2 * SET_STRIDE
  li32 s2, LOCK + 3 * SET_STRIDE
  li32 s3, LOCK + 4 * SET_STRIDE
  li32 s4, LOCK + 5 * SET_STRIDE
evict:
  pkt nop, nop, nop, "lw a0, 0(s0)"
  pkt nop, nop, nop, "lw a1, 0(s1)"
  pkt nop, nop, nop, "lw a2, 0(s2)"
  pkt nop, nop, nop, "lw a3, 0(s3)"
  pkt nop, nop, nop, "lw a4, 0(s4)"
  pkt nop, nop, nop, "jal x0, evict"

# context 0 waits for the other holders, leaving slot 3 free in most packets
check_main:
  li32 s4, done_flags
  pkt "addi a1, x0, 1", "addi a7, x0, 0"
wait_done:
  pkt "addi a7, a7, 1"
  pkt nop, nop, nop, "lw a5, 4(s4)"
  pkt "addi a7, a7, 1"
  pkt nop, nop, nop, "lw a6, 8(s4)"
  pkt "and a5, a5, a6"
  pkt nop, nop, nop, "bne a5, a1, wait_done"

  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_count a2, TOTAL
  pkt nop, nop, nop, "lw a2, 4(s0)"
  check_count a2, 3 * TOTAL
  pkt nop, nop, nop, "lw a2, 0(t4)"
  check_count a2, 0

# every value from 0 to TOTAL - 1 found exactly once
  li32 s5, section_log
  li32 s6, seen
  pkt "addi s7, x0, HOLDERS"
check_context:
  pkt "addi s8, x0, SECTIONS", "addi a3, s5, 0"
check_entry:
  pkt nop, nop, nop, "lw a2, 0(a3)"
  pkt "sltiu a5, a2, TOTAL"
  pkt nop, nop, nop, "beq a5, x0, log_bad"
  pkt "slli a4, a2, 2"
  pkt "add a4, a4, s6"
  pkt nop, nop, nop, "lw a5, 0(a4)"
  pkt "addi a6, x0, 1", nop, nop, "bne a5, x0, log_bad"
  pkt nop, nop, nop, "sw a6, 0(a4)"
  pkt "addi a3, a3, 4", "addi s8, s8, -1"
  pkt nop, nop, nop, "bne s8, x0, check_entry"
  pkt "addi s5, s5, LOG_STRIDE", "addi s7, s7, -1"
  pkt nop, nop, nop, "bne s7, x0, check_context"
  pkt nop, nop, nop, "jal x0, test_pass"

# a value out of range or found twice goes into the fail word under 0x7F
log_bad:
  pkt "andi t5, a2, 0x7FF", "lui t3, 0x7F"
  pkt "or t5, t5, t3", nop, nop, "jal x0, test_fail"

  test_end

  .data
  .balign 16
done_flags:
  .word 0, 0, 0, 0
section_log:
  .space HOLDERS * LOG_STRIDE
seen:
  .space 4 * TOTAL
