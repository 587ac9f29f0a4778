.include "dkd_test.inc"

  test_begin

.set traps_seen, 0

# the next recorded trap must match, and be the only new one
.macro expect_trap cause, epc, tval
  .set traps_seen, traps_seen + 1
  check_trap_count traps_seen
  check_trap traps_seen, \cause, \epc, \tval
.endm

  .text
test_main:
  use_trap_recorder
  li32 s0, trap_data
  li32 s1, 0x5EED1234
  pkt nop, nop, nop, "sw s1, 0(s0)"

# environment call and breakpoint
ecall_m:
  pkt nop, nop, nop, "ecall"
  expect_trap CAUSE_ECALL_M, ecall_m, 0
ebreak_m:
  pkt nop, nop, nop, "ebreak"
  expect_trap CAUSE_BREAK, ebreak_m, 0

# misaligned loads, and the faulting packet writes nothing
  pkt "addi a0, x0, 1", "addi a1, x0, 2"
  pkt "addi a2, x0, 3"
load_misaligned_w:
  pkt "addi a0, x0, 11", "addi a1, x0, 22", "mul a2, s1, s1", "lw a3, 1(s0)"
  expect_trap CAUSE_LOAD_MISALIGN, load_misaligned_w, trap_data + 1
  check_eq a0, 1
  check_eq a1, 2
  check_eq a2, 3
load_misaligned_h:
  pkt nop, nop, nop, "lh a3, 3(s0)"
  expect_trap CAUSE_LOAD_MISALIGN, load_misaligned_h, trap_data + 3
load_misaligned_hu:
  pkt nop, nop, nop, "lhu a3, 1(s0)"
  expect_trap CAUSE_LOAD_MISALIGN, load_misaligned_hu, trap_data + 1
load_misaligned_w2:
  pkt nop, nop, nop, "lw a3, 2(s0)"
  expect_trap CAUSE_LOAD_MISALIGN, load_misaligned_w2, trap_data + 2

# misaligned stores leave memory alone
store_misaligned_w:
  pkt "addi a0, x0, 7", nop, nop, "sw a0, 2(s0)"
  expect_trap CAUSE_STORE_MISALIGN, store_misaligned_w, trap_data + 2
store_misaligned_h:
  pkt nop, nop, nop, "sh a0, 1(s0)"
  expect_trap CAUSE_STORE_MISALIGN, store_misaligned_h, trap_data + 1
  check_eq a0, 1
  pkt nop, nop, nop, "lw a3, 0(s0)"
  check_reg a3, s1

# load access faults: i-tcm, unmapped and a bus error
  li32 s2, 0x00000100
  li32 s3, 0x00050000
  li32 s5, DKD_TB_ERR_BASE
  li32 s6, 0x00001001
load_fault_itcm:
  pkt nop, nop, nop, "lw a3, 0(s2)"
  expect_trap CAUSE_LOAD_FAULT, load_fault_itcm, 0x00000100
load_fault_unmapped:
  pkt nop, nop, nop, "lbu a3, 3(s3)"
  expect_trap CAUSE_LOAD_FAULT, load_fault_unmapped, 0x00050003
load_bus_error:
  pkt "addi a0, x0, 5", nop, nop, "lw a3, 0(s5)"
  expect_trap CAUSE_LOAD_FAULT, load_bus_error, DKD_TB_ERR_BASE
  check_eq a0, 1

# misalignment is reported ahead of the access fault
load_misaligned_fault:
  pkt nop, nop, nop, "lw a3, 0(s6)"
  expect_trap CAUSE_LOAD_MISALIGN, load_misaligned_fault, 0x00001001

# store access faults
store_fault_itcm:
  pkt nop, nop, nop, "sw s1, 0(s2)"
  expect_trap CAUSE_STORE_FAULT, store_fault_itcm, 0x00000100
store_fault_unmapped:
  pkt nop, nop, nop, "sb s1, 1(s3)"
  expect_trap CAUSE_STORE_FAULT, store_fault_unmapped, 0x00050001
store_misaligned_fault:
  pkt nop, nop, nop, "sw s1, 0(s6)"
  expect_trap CAUSE_STORE_MISALIGN, store_misaligned_fault, 0x00001001

# illegal packets
  .globl illegal_wrong_slot
illegal_wrong_slot:
  pkt "lw a0, 0(s0)"
  expect_trap CAUSE_ILLEGAL, illegal_wrong_slot, 0
  .globl illegal_alu_in_ls
illegal_alu_in_ls:
  pkt nop, nop, nop, "addi a0, x0, 9"
  check_eq a0, 1
  expect_trap CAUSE_ILLEGAL, illegal_alu_in_ls, 0
  .globl illegal_mul_in_alu
illegal_mul_in_alu:
  pkt nop, "mul a0, s1, s1"
  expect_trap CAUSE_ILLEGAL, illegal_mul_in_alu, 0
  .globl illegal_same_rd
illegal_same_rd:
  pkt "addi a0, x0, 1", "addi a0, x0, 2"
  expect_trap CAUSE_ILLEGAL, illegal_same_rd, 0
  check_eq a0, 1
  .globl illegal_same_rd_load
illegal_same_rd_load:
  pkt "addi a1, x0, 1", nop, nop, "lw a1, 0(s0)"
  expect_trap CAUSE_ILLEGAL, illegal_same_rd_load, 0
  .globl illegal_encoding
illegal_encoding:
  pkt "opword 0xFFFFFFFF"
  expect_trap CAUSE_ILLEGAL, illegal_encoding, 0
  .globl illegal_funct7
illegal_funct7:
  pkt ".insn r DKD_OPC_CUSTOM0, 0, 1, a0, a1, a2"
  expect_trap CAUSE_ILLEGAL, illegal_funct7, 0
  .globl illegal_sat16_rs2
illegal_sat16_rs2:
  pkt ".insn r DKD_OPC_CUSTOM0, 6, 0, a0, a1, a2"
  expect_trap CAUSE_ILLEGAL, illegal_sat16_rs2, 0
  .globl illegal_custom1_funct3
illegal_custom1_funct3:
  pkt ".insn i DKD_OPC_CUSTOM1, 0, a0, a1, 3"
  expect_trap CAUSE_ILLEGAL, illegal_custom1_funct3, 0
  .globl illegal_shift_imm
illegal_shift_imm:
  pkt ".insn i DKD_OPC_CUSTOM1, 4, a0, a1, 0x20"
  expect_trap CAUSE_ILLEGAL, illegal_shift_imm, 0
  .globl illegal_mac_rd
illegal_mac_rd:
  pkt nop, nop, ".insn r DKD_OPC_CUSTOM2, 0, 0, a0, a1, a2"
  expect_trap CAUSE_ILLEGAL, illegal_mac_rd, 0
  .globl illegal_mac_funct7
illegal_mac_funct7:
  pkt nop, nop, ".insn r DKD_OPC_CUSTOM2, 0, 0x10, x0, a1, a2"
  expect_trap CAUSE_ILLEGAL, illegal_mac_funct7, 0
  .globl illegal_amo
illegal_amo:
  pkt nop, nop, nop, "amoadd.w a0, a1, (s0)"
  expect_trap CAUSE_ILLEGAL, illegal_amo, 0
illegal_thread_create:
  pkt nop, nop, nop, ".insn r DKD_OPC_CUSTOM3, 0, 0x13, a0, a1, a2"
  expect_trap CAUSE_ILLEGAL, illegal_thread_create, 0
illegal_thread_join:
  pkt nop, nop, nop, ".insn r DKD_OPC_CUSTOM3, 1, 0, a0, a1, x0"
  expect_trap CAUSE_ILLEGAL, illegal_thread_join, 0
illegal_thread_exit:
  pkt nop, nop, nop, ".insn r DKD_OPC_CUSTOM3, 2, 0, x0, a1, x0"
  expect_trap CAUSE_ILLEGAL, illegal_thread_exit, 0
illegal_custom3_funct3:
  pkt nop, nop, nop, ".insn r DKD_OPC_CUSTOM3, 4, 0, x0, x0, x0"
  expect_trap CAUSE_ILLEGAL, illegal_custom3_funct3, 0
illegal_csr_unknown:
  pkt nop, nop, nop, "csrr a0, 0x7F0"
  expect_trap CAUSE_ILLEGAL, illegal_csr_unknown, 0
illegal_csr_write_ro:
  pkt nop, nop, nop, "csrw misa, s1"
  expect_trap CAUSE_ILLEGAL, illegal_csr_write_ro, 0
illegal_system:
  pkt nop, nop, nop, "opword 0x12000073"
  expect_trap CAUSE_ILLEGAL, illegal_system, 0
  check_eq a0, 1

# a read-only csr read with csrrs and x0 is legal
  pkt nop, nop, nop, "csrrs a0, misa, x0"
  check_eq a0, 0x40001100
  check_trap_count traps_seen

# misaligned control transfers, the link register is not written
  pkt nop, nop, nop, "jal x0, past_target"
aligned_target:
  pkt nop, nop, nop, "jal x0, test_fail"
  pkt nop, nop, nop, "jal x0, test_fail"
past_target:
  li32 s7, aligned_target
  pkt "addi ra, x0, 0"
jump_misaligned_jalr:
  pkt nop, nop, nop, "jalr ra, 4(s7)"
  expect_trap CAUSE_INSN_MISALIGN, jump_misaligned_jalr, aligned_target + 4
  check_eq ra, 0
jump_misaligned_jal:
  pkt nop, nop, nop, "jal ra, aligned_target + 8"
  expect_trap CAUSE_INSN_MISALIGN, jump_misaligned_jal, aligned_target + 8
  check_eq ra, 0
branch_misaligned:
  pkt nop, nop, nop, "beq x0, x0, aligned_target + 12"
  expect_trap CAUSE_INSN_MISALIGN, branch_misaligned, aligned_target + 12
  pkt nop, nop, nop, "bne x0, x0, aligned_target + 4"
  check_trap_count traps_seen

# fetch outside the i-tcm, resumed through trap_resume
  trap_resume_at after_fetch_fault
  li32 s8, 0x00010000
  pkt nop, nop, nop, "jalr x0, 0(s8)"
after_fetch_fault:
  expect_trap CAUSE_INSN_FAULT, 0x00010000, 0x00010000
  trap_resume_at after_fetch_dtcm
  li32 s8, DKD_DTCM_BASE
  pkt nop, nop, nop, "jalr x0, 0(s8)"
after_fetch_dtcm:
  expect_trap CAUSE_INSN_FAULT, DKD_DTCM_BASE, DKD_DTCM_BASE

# user mode: ecall, csr and mret restrictions, then back to m mode. region 15
# opens the whole address space to u mode
  pkt "addi s8, x0, -17", nop, nop, "csrw 0x7DF, x0"
  pkt nop, nop, nop, "csrw 0x7EF, s8"
  li32 s8, MSTATUS_MPP
  pkt nop, nop, nop, "csrc mstatus, s8"
  li32 s8, user_code
  pkt nop, nop, nop, "csrw mepc, s8"
  pkt nop, nop, nop, "mret"
after_user:
  check_trap_count traps_seen + 6
  check_trap traps_seen + 1, CAUSE_ECALL_U, user_ecall, 0
  check_trap traps_seen + 2, CAUSE_ILLEGAL, user_csr_mstatus, 0
  check_trap traps_seen + 3, CAUSE_ILLEGAL, user_mret, 0
  check_trap traps_seen + 4, CAUSE_ILLEGAL, user_wfi, 0
  check_trap traps_seen + 5, CAUSE_ILLEGAL, user_csr_write_cycle, 0
  check_trap traps_seen + 6, CAUSE_ECALL_U, user_exit, 0
  .set traps_seen, traps_seen + 6
  check_eq a0, 0x55
  pkt nop, nop, nop, "csrr a2, mhartid"
  check_eq a2, 0

  pkt nop, nop, nop, "jal x0, test_pass"

user_code:
user_ecall:
  pkt nop, nop, nop, "ecall"
user_csr_mstatus:
  pkt nop, nop, nop, "csrr a0, mstatus"
  pkt nop, nop, nop, "csrr a0, cycle"
  pkt nop, nop, nop, "csrr a0, instret"
user_mret:
  pkt nop, nop, nop, "mret"
user_wfi:
  pkt nop, nop, nop, "wfi"
user_csr_write_cycle:
  pkt nop, nop, nop, "csrw cycle, a0"
  li32 s9, trap_resume
  li32 s8, after_user
  pkt "addi a0, x0, 0x55", nop, nop, "sw s8, 0(s9)"
user_exit:
  pkt nop, nop, nop, "ecall"

  trap_recorder
  test_end

  .data
  .balign 16
trap_data:
  .space 16
