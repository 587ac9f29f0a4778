.include "dkd_test.inc"

  test_begin

.set traps_seen, 0

.macro expect_trap cause, epc, tval
  .set traps_seen, traps_seen + 1
  check_trap_count traps_seen
  check_trap traps_seen, \cause, \epc, \tval
.endm

  .text
test_main:
  use_trap_recorder
  li32 s0, lrsc_data
  li32 s1, 0x600DF00D
  li32 s2, 0x0BADC0DE
  pkt nop, nop, nop, "sw s1, 0(s0)"

# a reserved word is written, and the reservation is then gone
  pkt nop, nop, nop, "lr.w a0, (s0)"
  check_reg a0, s1
  pkt nop, nop, nop, "sc.w a1, s2, (s0)"
  check_eq a1, 0
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_reg a2, s2
  pkt nop, nop, nop, "sc.w a1, s1, (s0)"
  check_eq a1, 1
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_reg a2, s2

# a store of the same context leaves the reservation in place
  pkt nop, nop, nop, "lr.w a0, (s0)"
  pkt nop, nop, nop, "sw s1, 4(s0)"
  pkt nop, nop, nop, "sc.w a1, s1, (s0)"
  check_eq a1, 0
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_reg a2, s1

# sc.w to another granule fails and writes nothing
  li32 s5, lrsc_data + 16
  pkt nop, nop, nop, "lr.w a0, (s0)"
  pkt nop, nop, nop, "sc.w a1, s2, (s5)"
  check_eq a1, 1
  pkt nop, nop, nop, "lw a2, 16(s0)"
  check_eq a2, 0

# a failed sc.w still clears the reservation
  pkt nop, nop, nop, "sc.w a1, s2, (s0)"
  check_eq a1, 1

# sc.w right after a store to the same word sees the stored value first
  pkt nop, nop, nop, "lr.w a0, (s0)"
  pkt nop, nop, nop, "sw s2, 0(s0)"
  pkt nop, nop, nop, "sc.w a1, s1, (s0)"
  pkt nop, nop, nop, "lw a2, 0(s0)"
  check_eq a1, 0
  check_reg a2, s1

# misaligned lr.w and sc.w
  li32 s3, lrsc_data + 2
  pkt "addi a1, x0, 5"
lr_misaligned:
  pkt nop, nop, nop, "lr.w a0, (s3)"
  expect_trap CAUSE_LOAD_MISALIGN, lr_misaligned, lrsc_data + 2
sc_misaligned:
  pkt nop, nop, nop, "sc.w a1, s2, (s3)"
  expect_trap CAUSE_STORE_MISALIGN, sc_misaligned, lrsc_data + 2
  check_eq a1, 5

# fences and cache maintenance only order the context
  li32 s4, DKD_DEV_BASE + 0x2000
  pkt nop, nop, nop, "sw s1, 0(s4)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "sw s2, 8(s0)"
  pkt nop, nop, nop, "fence rw, rw"
  pkt nop, nop, nop, "lw a0, 0(s4)"
  check_reg a0, s1
  pkt "addi a3, x0, 3", nop, nop, "fence.i"
  pkt "addi a3, a3, 1", nop, nop, "dclean s0"
  pkt "addi a3, a3, 1", nop, nop, "dinval s0"
  pkt "addi a3, a3, 1", nop, nop, "dflush s0"
  pkt "addi a3, a3, 1", nop, nop, "dcleanall"
  pkt "addi a3, a3, 1", nop, nop, "dinvalall"
  pkt "addi a3, a3, 1", nop, nop, "dflushall"
  pkt "addi a3, a3, 1", nop, nop, "iinvalall"
  check_eq a3, 10
  pkt nop, nop, nop, "lw a2, 8(s0)"
  check_reg a2, s2
  check_trap_count traps_seen

  pkt nop, nop, nop, "jal x0, test_pass"

  trap_recorder
  test_end

  .data
  .balign 16
lrsc_data:
  .space 32
