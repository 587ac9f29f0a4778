.include "dkd_test.inc"

  test_begin

.set traps_seen, 0

.macro expect_trap cause, epc, tval
  .set traps_seen, traps_seen + 1
  check_trap_count traps_seen
  check_trap traps_seen, \cause, \epc, \tval
.endm

# region n from two registers, base and limit with permissions
.macro region n, base, config
  pkt nop, nop, nop, "csrw DKD_MPUADDR0 + \n, \base"
  pkt nop, nop, nop, "csrw DKD_MPUCFG0 + \n, \config"
.endm

.macro region_at n, first, last, permissions
  li32 s0, \first
  li32 s1, \last + \permissions
  region \n, s0, s1
.endm

# mret into u mode at a label
.macro enter_user label
  li32 s11, MSTATUS_MPP
  pkt nop, nop, nop, "csrc mstatus, s11"
  li32 s11, \label
  pkt nop, nop, nop, "csrw mepc, s11"
  pkt nop, nop, nop, "mret"
.endm

  .text
test_main:
  use_trap_recorder

# a disabled region over everything is never matched
  region_at 0, 0x00000000, 0xFFFFFF60, DKD_MPU_R + DKD_MPU_W + DKD_MPU_X

# code: a function without execute ahead of the i-tcm with execute only
  region_at 1, no_exec, no_exec, DKD_MPU_EN + DKD_MPU_R
  region_at 2, 0x00000000, 0x0000FF60, DKD_MPU_EN + DKD_MPU_X

# data areas, one 32-byte granule each, then the rest of the d-tcm read-write
  region_at 3, area_rw, area_rw, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_W
  region_at 4, area_ro, area_ro, DKD_MPU_EN + DKD_MPU_R
  region_at 5, area_wo, area_wo, DKD_MPU_EN + DKD_MPU_W
  region_at 6, area_none, area_none, DKD_MPU_EN
  region_at 7, DKD_DEV_BASE + 0x3000, DKD_DEV_BASE + 0x3060, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_W
  region_at 8, DKD_DTCM_BASE, DKD_DTCM_BASE + 0x1FF60, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_W

# regions read back, low bits of the base read 0
  li32 s0, area_ro + 0x1F
  pkt nop, nop, nop, "csrw DKD_MPUADDR0 + 12, s0"
  pkt nop, nop, nop, "csrr a0, DKD_MPUADDR0 + 12"
  check_eq a0, area_ro
  pkt nop, nop, nop, "csrr a0, DKD_MPUCFG0 + 4"
  check_eq a0, area_ro + DKD_MPU_EN + DKD_MPU_R
  li32 s0, 0xFFFFFF66
  pkt nop, nop, nop, "csrw DKD_MPUCFG0 + 12, s0"
  pkt nop, nop, nop, "csrr a0, DKD_MPUCFG0 + 12"
  check_eq a0, 0xFFFFFF66
  pkt nop, nop, nop, "csrw DKD_MPUCFG0 + 12, x0"

  li32 s2, area_rw
  li32 s3, area_ro
  li32 s4, area_wo
  li32 s5, area_none
  li32 s6, DKD_DEV_BASE + 0x3000
  li32 s7, 0x5A5A0101
  enter_user user_code

after_user:
  check_trap_count traps_seen + 19
  check_trap traps_seen + 1, CAUSE_STORE_FAULT, user_store_ro, area_ro + 4
  check_trap traps_seen + 2, CAUSE_LOAD_FAULT, user_load_wo, area_wo + 8
  check_trap traps_seen + 3, CAUSE_LOAD_FAULT, user_load_none, area_none + 2
  check_trap traps_seen + 4, CAUSE_STORE_FAULT, user_store_none, area_none + 12
  check_trap traps_seen + 5, CAUSE_LOAD_FAULT, user_load_unmatched, 0x00040000
  check_trap traps_seen + 6, CAUSE_STORE_FAULT, user_store_device, DKD_DEV_BASE + 0x3080
  check_trap traps_seen + 7, CAUSE_LOAD_MISALIGN, user_load_misaligned, area_none + 1
  check_trap traps_seen + 8, CAUSE_STORE_FAULT, user_sc_ro, area_ro
  check_trap traps_seen + 9, CAUSE_LOAD_FAULT, user_lr_wo, area_wo
  check_trap traps_seen + 10, CAUSE_LOAD_FAULT, user_lr_none, area_none
  check_trap traps_seen + 11, CAUSE_STORE_FAULT, user_sc_none, area_none
  check_trap traps_seen + 12, CAUSE_STORE_FAULT, user_dinval_ro, area_ro + 0x10
  check_trap traps_seen + 13, CAUSE_STORE_FAULT, user_dflush_none, area_none
  check_trap traps_seen + 14, CAUSE_STORE_FAULT, user_dclean_unmatched, 0x00050000
  check_trap traps_seen + 15, CAUSE_ILLEGAL, user_dinvalall, 0
  check_trap traps_seen + 16, CAUSE_ILLEGAL, user_csr_mpu, 0
  check_trap traps_seen + 17, CAUSE_ILLEGAL, user_iinvalall, 0
  check_trap traps_seen + 18, CAUSE_INSN_FAULT, no_exec, no_exec
  check_trap traps_seen + 19, CAUSE_INSN_FAULT, data_code, data_code
  .set traps_seen, traps_seen + 19
  check_eq a0, 0x5A5A0101
  check_eq a1, 0x0000A004
  check_eq a2, 0x5A5A0101
  check_eq a3, 0
  check_eq a4, 1
  check_eq a5, 0x5A5A0101

# the stores that faulted left memory alone
  pkt nop, nop, nop, "lw a0, 4(s3)"
  check_eq a0, 0x0000A004
  pkt nop, nop, nop, "lw a0, 12(s5)"
  check_eq a0, 0x0000C00C
  pkt nop, nop, nop, "lw a0, 8(s4)"
  check_eq a0, 0x5A5A0101

# m mode passes every unlocked region
  pkt nop, nop, nop, "sw s7, 0(s3)"
  pkt nop, nop, nop, "lw a0, 0(s5)"
  check_eq a0, 0x0000C000
  pkt nop, nop, nop, "jal ra, no_exec"
  check_eq a6, 0x77
  check_trap_count traps_seen

# a locked region binds m mode, and an unlocked region below it does not decide there
  region_at 9, area_lock, area_lock, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_W
  region_at 10, area_lock, area_lock, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_L
  region_at 11, area_lock_none, area_lock_none, DKD_MPU_EN + DKD_MPU_L
  li32 s0, area_lock
  li32 s1, area_lock_none
lock_store:
  pkt nop, nop, nop, "sw s7, 8(s0)"
  expect_trap CAUSE_STORE_FAULT, lock_store, area_lock + 8
  pkt nop, nop, nop, "lw a0, 8(s0)"
  check_eq a0, 0x0000D008
lock_load_none:
  pkt nop, nop, nop, "lw a0, 4(s1)"
  expect_trap CAUSE_LOAD_FAULT, lock_load_none, area_lock_none + 4
lock_sc:
  pkt nop, nop, nop, "lr.w a0, (s0)"
  pkt nop, nop, nop, "sc.w a1, s7, (s0)"
  expect_trap CAUSE_STORE_FAULT, lock_sc + 16, area_lock
lock_cmo:
  pkt nop, nop, nop, "dclean s1"
  expect_trap CAUSE_STORE_FAULT, lock_cmo, area_lock_none

# writes to a locked region's csrs are ignored, and so is unlocking it
  li32 s2, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_W
  pkt nop, nop, nop, "csrw DKD_MPUCFG0 + 10, s2"
  pkt nop, nop, nop, "csrw DKD_MPUADDR0 + 10, x0"
  pkt nop, nop, nop, "csrr a0, DKD_MPUCFG0 + 10"
  check_eq a0, area_lock + DKD_MPU_EN + DKD_MPU_R + DKD_MPU_L
  pkt nop, nop, nop, "csrr a0, DKD_MPUADDR0 + 10"
  check_eq a0, area_lock
lock_store_again:
  pkt nop, nop, nop, "sw s7, 0(s0)"
  expect_trap CAUSE_STORE_FAULT, lock_store_again, area_lock

# a locked region without execute stops an m-mode call
  region_at 12, no_exec_locked, no_exec_locked, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_L
  trap_resume_at after_locked_call
  pkt nop, nop, nop, "jal ra, no_exec_locked"
after_locked_call:
  expect_trap CAUSE_INSN_FAULT, no_exec_locked, no_exec_locked

# in u mode the unlocked region 9 decides first, so the store is allowed
  li32 s0, area_lock
  enter_user user_lock
after_user_lock:
  check_trap_count traps_seen + 1
  check_trap traps_seen + 1, CAUSE_ECALL_U, user_lock_exit, 0
  .set traps_seen, traps_seen + 1
  pkt nop, nop, nop, "lw a0, 12(s0)"
  check_eq a0, 0x5A5A0101
  pkt nop, nop, nop, "jal x0, test_pass"

user_lock:
  pkt nop, nop, nop, "sw s7, 12(s0)"
  li32 s9, trap_resume
  li32 s8, after_user_lock
  pkt nop, nop, nop, "sw s8, 0(s9)"
user_lock_exit:
  pkt nop, nop, nop, "ecall"

# u mode: every permission on loads, stores, lr/sc and cache operations
user_code:
  pkt nop, nop, nop, "sw s7, 0(s2)"
  pkt nop, nop, nop, "lw a0, 0(s2)"
  pkt nop, nop, nop, "lw a1, 4(s3)"
user_store_ro:
  pkt nop, nop, nop, "sw s7, 4(s3)"
  pkt nop, nop, nop, "sw s7, 8(s4)"
user_load_wo:
  pkt nop, nop, nop, "lw a0, 8(s4)"
user_load_none:
  pkt nop, nop, nop, "lhu a0, 2(s5)"
user_store_none:
  pkt nop, nop, nop, "sb s7, 12(s5)"
  li32 s8, 0x00040000
user_load_unmatched:
  pkt nop, nop, nop, "lw a0, 0(s8)"
  pkt nop, nop, nop, "sw s7, 0x40(s6)"
  pkt nop, nop, nop, "lw a2, 0x40(s6)"
user_store_device:
  pkt nop, nop, nop, "sh s7, 0x80(s6)"
user_load_misaligned:
  pkt nop, nop, nop, "lw a0, 1(s5)"

# lr and sc, both failing sc forms with rd written
  pkt nop, nop, nop, "lr.w a5, (s3)"
user_sc_ro:
  pkt nop, nop, nop, "sc.w a3, s7, (s3)"
user_lr_wo:
  pkt nop, nop, nop, "lr.w a0, (s4)"
  pkt nop, nop, nop, "lr.w a5, (s2)"
  pkt nop, nop, nop, "sc.w a3, s7, (s2)"
  pkt nop, nop, nop, "sc.w a4, s7, (s4)"
user_lr_none:
  pkt nop, nop, nop, "lr.w a0, (s5)"
user_sc_none:
  pkt nop, nop, nop, "sc.w a0, s7, (s5)"

# cache maintenance by address is checked as a store, the whole-cache forms are illegal
  pkt "addi s8, s3, 0x10"
  pkt nop, nop, nop, "dclean s2"
user_dinval_ro:
  pkt nop, nop, nop, "dinval s8"
  pkt nop, nop, nop, "dflush s4"
user_dflush_none:
  pkt nop, nop, nop, "dflush s5"
  li32 s8, 0x00050000
user_dclean_unmatched:
  pkt nop, nop, nop, "dclean s8"
user_dinvalall:
  pkt nop, nop, nop, "dinvalall"
user_csr_mpu:
  pkt nop, nop, nop, "csrr a0, DKD_MPUCFG0 + 3"
user_iinvalall:
  pkt nop, nop, nop, "iinvalall"

# fetch: a call into the region without execute, then a jump into the d-tcm, each
# resumed in m mode
  pkt "addi a6, x0, 0"
  li32 s9, trap_resume
  li32 s10, after_no_exec
  pkt nop, nop, nop, "sw s10, 0(s9)"
  pkt nop, nop, nop, "jal ra, no_exec"
after_no_exec:
  enter_user user_fetch_data
user_fetch_data:
  li32 s8, data_code
  li32 s9, trap_resume
  li32 s10, after_user
  pkt nop, nop, nop, "sw s10, 0(s9)"
  pkt nop, nop, nop, "jalr x0, 0(s8)"

# each function in a granule of its own
  .balign 256
no_exec:
  pkt "addi a6, x0, 0x77"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
  .balign 256
no_exec_locked:
  pkt "addi a6, x0, 0x78"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
  .balign 256

  trap_recorder
  test_end

  .data
  .balign 256
area_rw:
  .word 0xA000, 0xA004, 0xA008, 0xA00C, 0xA010, 0xA014, 0xA018, 0xA01C
  .balign 256
area_ro:
  .word 0xA000, 0xA004, 0xA008, 0xA00C, 0xA010, 0xA014, 0xA018, 0xA01C
  .balign 256
area_wo:
  .word 0xB000, 0xB004, 0xB008, 0xB00C, 0xB010, 0xB014, 0xB018, 0xB01C
  .balign 256
area_none:
  .word 0xC000, 0xC004, 0xC008, 0xC00C, 0xC010, 0xC014, 0xC018, 0xC01C
  .balign 256
area_lock:
  .word 0xD000, 0xD004, 0xD008, 0xD00C, 0xD010, 0xD014, 0xD018, 0xD01C
  .balign 256
area_lock_none:
  .word 0xE000, 0xE004, 0xE008, 0xE00C, 0xE010, 0xE014, 0xE018, 0xE01C
  .balign 256
data_code:
  .word 0x00000013, 0x00000013, 0x00000013, 0x00000013
