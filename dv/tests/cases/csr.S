.include "dkd_test.inc"

  test_begin

  .text
test_main:
  li32 s1, 0xA5A5F00F

# mscratch and the read-modify-write forms
  pkt nop, nop, nop, "csrw mscratch, s1"
  pkt nop, nop, nop, "csrr a0, mscratch"
  check_reg a0, s1
  pkt "addi a1, x0, 0x0F0"
  pkt nop, nop, nop, "csrrs a2, mscratch, a1"
  check_reg a2, s1
  pkt nop, nop, nop, "csrrc a3, mscratch, s1"
  check_eq a3, 0xA5A5F0FF
  pkt nop, nop, nop, "csrrwi a4, mscratch, 21"
  check_eq a4, 0x000000F0
  pkt nop, nop, nop, "csrrsi a4, mscratch, 10"
  check_eq a4, 21
  pkt nop, nop, nop, "csrrci a4, mscratch, 17"
  check_eq a4, 31
  pkt nop, nop, nop, "csrr a4, mscratch"
  check_eq a4, 14

# csrrs and csrrc with x0 only read
  pkt nop, nop, nop, "csrrs a5, mscratch, x0"
  pkt nop, nop, nop, "csrrc a5, mscratch, x0"
  check_eq a5, 14

# mstatus keeps only mie, mpie and mpp
  pkt "addi a0, x0, -1", nop, nop, "csrr s2, mstatus"
  pkt nop, nop, nop, "csrw mstatus, a0"
  pkt nop, nop, nop, "csrr a1, mstatus"
  check_eq a1, 0x00001888
  pkt nop, nop, nop, "csrw mstatus, x0"
  pkt nop, nop, nop, "csrr a1, mstatus"
  check_eq a1, 0

# mtvec base and mode, modes 2 and 3 read 0
  pkt nop, nop, nop, "csrr s3, mtvec"
  pkt nop, nop, nop, "csrw mtvec, a0"
  pkt nop, nop, nop, "csrr a1, mtvec"
  check_eq a1, 0xFFFFFFF0
  li32 a2, 0x00001235
  pkt nop, nop, nop, "csrw mtvec, a2"
  pkt nop, nop, nop, "csrr a1, mtvec"
  check_eq a1, 0x00001231
  pkt nop, nop, nop, "csrw mtvec, s3"

# mepc clears bits 3 to 0, mcause and mtval hold any value
  li32 a2, 0x12345677
  pkt nop, nop, nop, "csrw mepc, a2"
  pkt nop, nop, nop, "csrr a1, mepc"
  check_eq a1, 0x12345670
  pkt nop, nop, nop, "csrw mcause, a2"
  pkt nop, nop, nop, "csrr a1, mcause"
  check_reg a1, a2
  pkt nop, nop, nop, "csrw mtval, s1"
  pkt nop, nop, nop, "csrr a1, mtval"
  check_reg a1, s1

# identification
  pkt nop, nop, nop, "csrr a1, misa"
  check_eq a1, 0x40001100
  pkt nop, nop, nop, "csrr a1, mhartid"
  check_eq a1, 0
  pkt nop, nop, nop, "csrr a1, tid"
  check_eq a1, 1
  pkt nop, nop, nop, "csrr a1, mip"
  check_eq a1, 0

# mie, prio and level read back
  li32 a2, MIE_MEIE | MIE_BUSERR
  pkt nop, nop, nop, "csrw mie, a2"
  pkt nop, nop, nop, "csrr a1, mie"
  check_reg a1, a2
  pkt nop, nop, nop, "csrw mie, x0"
  pkt nop, nop, nop, "csrr a1, prio"
  check_eq a1, 0
  pkt nop, nop, nop, "csrwi prio, 9"
  pkt nop, nop, nop, "csrr a1, prio"
  check_eq a1, 9
  pkt nop, nop, nop, "csrw prio, x0"
  pkt nop, nop, nop, "csrr a1, level"
  check_eq a1, 0
  pkt "addi a2, x0, 0x21"
  pkt nop, nop, nop, "csrw level, a2"
  pkt nop, nop, nop, "csrr a1, level"
  check_eq a1, 0x21
  pkt nop, nop, nop, "csrw level, x0"

# minstret counts packets, a read sees every older packet committed
  pkt nop, nop, nop, "csrr a0, minstret"
  pkt "addi a2, x0, 1"
  pkt "addi a2, a2, 1", "addi a3, x0, 3", "mul a4, a2, a2"
  pkt nop, "addi a3, a3, 1"
  pkt nop, nop, "mul a4, a4, a4"
  pkt "addi a2, a2, 1"
  pkt nop, nop, nop, "csrr a1, minstret"
  pkt "sub a5, a1, a0"
  check_eq a5, 6
  pkt nop, nop, nop, "csrr a0, minstret"
  pkt nop, nop, nop, "csrr a1, instret"
  pkt "sub a5, a1, a0"
  check_eq a5, 1

# a loop adds exactly its packets, mispredicted ones not counted
  pkt "addi a2, x0, 10", nop, nop, "csrr a0, minstret"
loop_counted:
  pkt "addi a2, a2, -1"
  pkt nop, nop, nop, "bne a2, x0, loop_counted"
  pkt nop, nop, nop, "csrr a1, minstret"
  pkt "sub a5, a1, a0"
  check_eq a5, 21

# mcycle moves forward and can be written
  pkt nop, nop, nop, "csrr a0, mcycle"
  pkt "addi a2, x0, 0"
  pkt nop, nop, nop, "csrr a1, mcycle"
  pkt "sub a5, a1, a0"
  pkt nop, nop, nop, "bge x0, a5, mcycle_stuck"
  pkt nop, nop, nop, "csrr a0, cycle"
  pkt nop, nop, nop, "csrw mcycle, x0"
  pkt nop, nop, nop, "csrr a1, mcycle"
  pkt "sltiu a5, a1, 100"
  check_eq a5, 1
  pkt nop, nop, nop, "csrr a1, mcycleh"
  check_eq a1, 0

  pkt nop, nop, nop, "csrw mstatus, s2"
  pkt nop, nop, nop, "jal x0, test_pass"

mcycle_stuck:
  pkt "addi t5, x0, 0x7FF", nop, nop, "jal x0, test_fail"

  test_end
