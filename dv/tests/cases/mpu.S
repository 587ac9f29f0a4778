.include "dkd_test.inc"

  test_begin

.set traps_seen, 0

.macro expect_trap cause, epc, tval
  .set traps_seen, traps_seen + 1
  check_trap_count traps_seen
  check_trap traps_seen, \cause, \epc, \tval
.endm

# mpucfg permission bits
.equ MPU_R, 0x01
.equ MPU_W, 0x02
.equ MPU_X, 0x04
.equ MPU_EN, 0x08
.equ MPU_L, 0x10

# region n from base to the granule holding limit
.macro region n, base, limit, perm
  li32 a0, \base
  pkt nop, nop, nop, "csrw 0x7D0 + \n, a0"
  li32 a0, \limit
  pkt "andi a0, a0, -32"
  pkt "ori a0, a0, \perm"
  pkt nop, nop, nop, "csrw 0x7E0 + \n, a0"
.endm

  .text
test_main:
  use_trap_recorder

# every region resets disabled and unlocked, and m mode runs unchecked
  pkt nop, nop, nop, "csrr a1, 0x7E5"
  check_eq a1, 0
  pkt nop, nop, nop, "csrr a1, 0x7DF"
  check_eq a1, 0

# u mode regions; region 0 takes one code granule out of region 1, and region 2
# makes a read-only window in the data page of region 3
  region 0, nox_code, nox_code, MPU_R | MPU_EN
  region 1, 0, 0xFFE0, MPU_X | MPU_EN
  region 2, mpu_window, mpu_window, MPU_R | MPU_EN
  region 3, mpu_window, mpu_page + 32, MPU_R | MPU_W | MPU_EN
  region 4, trap_log, trap_resume, MPU_R | MPU_W | MPU_EN
  region 5, DKD_TEST_END, DKD_TEST_END, MPU_W | MPU_EN

# base bits 4:0 read 0, mpucfg keeps every bit
  li32 a0, 0x12345677
  pkt nop, nop, nop, "csrw 0x7DA, a0"
  pkt nop, nop, nop, "csrr a1, 0x7DA"
  check_eq a1, 0x12345660
  li32 a0, 0xFFFFFFF7
  pkt nop, nop, nop, "csrw 0x7EA, a0"
  pkt nop, nop, nop, "csrr a1, 0x7EA"
  check_eq a1, 0xFFFFFFF7
  pkt nop, nop, nop, "csrw 0x7EA, x0"
  pkt nop, nop, nop, "csrr a1, 0x7E2"
  check_eq a1, mpu_window + MPU_R + MPU_EN

# m mode ignores unlocked regions
  li32 s2, mpu_window
  li32 s3, mpu_other
  li32 s1, 0x5EED0001
  pkt nop, nop, nop, "sw s1, 0(s2)"
  pkt nop, nop, nop, "lw a1, 0(s3)"
  check_eq a1, 0x33333333

# drop to u mode
  li32 s0, mpu_page
  li32 s4, DKD_DEV_BASE + 0x100
  li32 a0, user_code
  pkt nop, nop, nop, "csrw mepc, a0"
  li32 a0, MSTATUS_MPP
  pkt nop, nop, nop, "csrc mstatus, a0"
  pkt nop, nop, nop, "mret"

user_code:
  pkt nop, nop, nop, "sw s1, 4(s0)"
  pkt nop, nop, nop, "lw a1, 4(s0)"
  check_reg a1, s1
  pkt nop, nop, nop, "lw a1, 0(s2)"
  check_reg a1, s1

# the lowest matching region decides
u_store_window:
  pkt "addi a2, x0, 9", nop, nop, "sw a2, 8(s2)"
  expect_trap CAUSE_STORE_FAULT, u_store_window, mpu_window + 8
  check_eq a2, 0
  pkt nop, nop, nop, "lw a1, 8(s2)"
  check_eq a1, 0x11111111

# no region, and the device region
u_load_other:
  pkt nop, nop, nop, "lw a1, 0(s3)"
  expect_trap CAUSE_LOAD_FAULT, u_load_other, mpu_other
u_store_other:
  pkt nop, nop, nop, "sb a1, 3(s3)"
  expect_trap CAUSE_STORE_FAULT, u_store_other, mpu_other + 3
u_load_device:
  pkt nop, nop, nop, "lw a1, 0(s4)"
  expect_trap CAUSE_LOAD_FAULT, u_load_device, DKD_DEV_BASE + 0x100

# misalignment comes before the mpu
u_misaligned:
  pkt nop, nop, nop, "lw a1, 2(s3)"
  expect_trap CAUSE_LOAD_MISALIGN, u_misaligned, mpu_other + 2

# lr.w is a load and sc.w a store
  pkt nop, nop, nop, "lr.w a1, (s2)"
  check_reg a1, s1
u_sc_window:
  pkt nop, nop, nop, "sc.w a1, s1, (s2)"
  expect_trap CAUSE_STORE_FAULT, u_sc_window, mpu_window
u_lr_other:
  pkt nop, nop, nop, "lr.w a1, (s3)"
  expect_trap CAUSE_LOAD_FAULT, u_lr_other, mpu_other

# cache maintenance by address is a store, the whole-cache forms are illegal
  pkt nop, nop, nop, "dclean s0"
u_dclean_window:
  pkt nop, nop, nop, "dinval s2"
  expect_trap CAUSE_STORE_FAULT, u_dclean_window, mpu_window
u_dcleanall:
  pkt nop, nop, nop, "dcleanall"
  expect_trap CAUSE_ILLEGAL, u_dcleanall, 0
u_iinvalall:
  pkt nop, nop, nop, "iinvalall"
  expect_trap CAUSE_ILLEGAL, u_iinvalall, 0
u_csr:
  pkt nop, nop, nop, "csrr a1, 0x7D0"
  expect_trap CAUSE_ILLEGAL, u_csr, 0

# a packet without execute permission, back to m mode through the recorder
  trap_resume_at back_in_m
  pkt nop, nop, nop, "jal x0, nox_code"
back_in_m:
  expect_trap CAUSE_INSN_FAULT, nox_code, nox_code
  pkt nop, nop, nop, "csrr a1, mstatus"
  check_eq a1, 0x80

# a locked region binds m mode and ignores writes to both its csrs
  region 6, mpu_locked, mpu_locked, MPU_R | MPU_EN | MPU_L
  li32 s5, mpu_locked
  pkt nop, nop, nop, "lw a1, 0(s5)"
  check_eq a1, 0x44444444
m_store_locked:
  pkt nop, nop, nop, "sw s1, 4(s5)"
  expect_trap CAUSE_STORE_FAULT, m_store_locked, mpu_locked + 4
  pkt nop, nop, nop, "csrw 0x7D6, x0"
  pkt nop, nop, nop, "csrw 0x7E6, x0"
  pkt nop, nop, nop, "csrr a1, 0x7E6"
  check_eq a1, mpu_locked + MPU_R + MPU_EN + MPU_L
  pkt nop, nop, nop, "csrr a1, 0x7D6"
  check_eq a1, mpu_locked
m_store_locked2:
  pkt nop, nop, nop, "sw s1, 0(s5)"
  expect_trap CAUSE_STORE_FAULT, m_store_locked2, mpu_locked

# the packet after an mpu write is fetched again and checked
  trap_resume_at after_lock
  li32 a0, locked_code
  pkt nop, nop, nop, "csrw 0x7D7, a0"
  pkt "andi a0, a0, -32"
  pkt "ori a0, a0, MPU_R | MPU_EN | MPU_L"
  pkt nop, nop, nop, "jal x0, lock_step"

  .balign 32
lock_step:
  pkt nop, nop, nop, "csrw 0x7E7, a0"
locked_code:
  pkt "addi a3, x0, 5"
  pkt nop, nop, nop, "jal x0, test_fail"
after_lock:
  expect_trap CAUSE_INSN_FAULT, locked_code, locked_code
  check_eq a3, 0
  pkt nop, nop, nop, "jal x0, test_pass"

  .balign 32
nox_code:
  pkt "addi a3, x0, 7"
  pkt nop, nop, nop, "jal x0, test_fail"

  trap_recorder
  test_end

  .data
  .balign 32
mpu_window:
  .word 0x11111111, 0x11111111, 0x11111111, 0x11111111
  .word 0x11111111, 0x11111111, 0x11111111, 0x11111111
mpu_page:
  .space 64
mpu_other:
  .word 0x33333333, 0x33333333, 0x33333333, 0x33333333
  .word 0x33333333, 0x33333333, 0x33333333, 0x33333333
mpu_locked:
  .word 0x44444444, 0x44444444, 0x44444444, 0x44444444
  .word 0x44444444, 0x44444444, 0x44444444, 0x44444444
