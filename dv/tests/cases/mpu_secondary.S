.include "dkd_test.inc"

  test_begin

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"

.macro region n, base, config
  pkt nop, nop, nop, "csrw DKD_MPUADDR0 + \n, \base"
  pkt nop, nop, nop, "csrw DKD_MPUCFG0 + \n, \config"
.endm

.macro region_at n, first, last, permissions
  li32 s0, \first
  li32 s1, \last + \permissions
  region \n, s0, s1
.endm

.macro enter_user label
  li32 s11, MSTATUS_MPP
  pkt nop, nop, nop, "csrc mstatus, s11"
  li32 s11, \label
  pkt nop, nop, nop, "csrw mepc, s11"
  pkt nop, nop, nop, "mret"
.endm

# the primary alternates slot pairs, so the full packets of context 1 split
  .text
test_main:
  li32 s9, done_flag
  li32 s8, 20000
  pkt "addi t0, x0, 0", "addi t1, x0, 0", "mul t2, x0, x0"
  pkt "addi s6, x0, 0", "addi s7, x0, 0"
primary_loop:
  pkt "addi t0, t0, 1", "addi t1, t1, 3", nop, nop
  pkt nop, nop, "mul t2, t0, t1", "lw a0, 0(s9)"
  pkt "addi s8, s8, -1", "xor t1, t1, t0", nop, nop
  pkt nop, nop, "mul t2, t2, t1", "bne a0, x0, primary_done"
  pkt "addi s6, s6, 1", "addi s7, s7, 1", nop, "bne s8, x0, primary_loop"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"

primary_done:
  check_eq a0, 1
  pkt nop, nop, nop, "jal x0, test_pass"

# context 1: regions, then u mode
ctx1_main:
  use_trap_recorder
  region_at 0, user_code, user_code + 0x1E0, DKD_MPU_EN + DKD_MPU_X
  region_at 1, area_ro, area_ro, DKD_MPU_EN + DKD_MPU_R
  region_at 2, area_wo, area_wo, DKD_MPU_EN + DKD_MPU_W
  region_at 3, area_none, area_none, DKD_MPU_EN
  region_at 4, no_exec, no_exec, DKD_MPU_EN + DKD_MPU_R
  region_at 5, DKD_DTCM_BASE, DKD_DTCM_BASE + 0x1FFE0, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_W
  li32 s2, area_ro
  li32 s3, area_wo
  li32 s4, area_none
  li32 s5, DKD_DEV_BASE + 0x4000
  li32 s7, 0x5A5A0202
  pkt "addi a0, x0, 0", "addi a1, x0, 0"
  pkt "addi a2, x0, 0", "addi a3, x0, 0"
  pkt "addi a4, x0, 0", "addi a5, x0, 0"
  pkt "addi a6, x0, 0"
  enter_user user_code

after_no_exec:
  enter_user user_fetch

after_user:
  check_trap_count 13
  check_trap 1, CAUSE_STORE_FAULT, u_store_ro, area_ro + 4
  check_trap 2, CAUSE_LOAD_FAULT, u_load_wo, area_wo + 8
  check_trap 3, CAUSE_LOAD_FAULT, u_load_none, area_none
  check_trap 4, CAUSE_STORE_FAULT, u_store_none, area_none + 2
  check_trap 5, CAUSE_LOAD_FAULT, u_lr_wo, area_wo
  check_trap 6, CAUSE_LOAD_FAULT, u_lr_none, area_none
  check_trap 7, CAUSE_STORE_FAULT, u_sc_ro, area_ro
  check_trap 8, CAUSE_STORE_FAULT, u_sc_none, area_none
  check_trap 9, CAUSE_LOAD_FAULT, u_load_unmatched, DKD_DEV_BASE + 0x4000
  check_trap 10, CAUSE_STORE_FAULT, u_store_unmatched, DKD_DEV_BASE + 0x4010
  check_trap 11, CAUSE_STORE_MISALIGN, u_misaligned, area_ro + 1
  check_trap 12, CAUSE_INSN_FAULT, no_exec, no_exec
  check_trap 13, CAUSE_INSN_FAULT, unmapped_code, unmapped_code

# the faulting split packets wrote nothing, the allowed accesses went through
  check_eq a0, 0x0000F000
  check_eq a1, 0
  check_eq a2, 0
  check_eq a3, 0
  check_eq a4, 0
  check_eq a5, 0x0000F000
  check_eq a6, 0
  pkt nop, nop, nop, "lw a0, 4(s2)"
  check_eq a0, 0x0000F004
  pkt nop, nop, nop, "lw a0, 8(s3)"
  check_eq a0, 0x5A5A0202
  pkt nop, nop, nop, "lw a0, 0(s4)"
  check_eq a0, 0x0000E000

  li32 s9, done_flag
  pkt "addi s8, x0, 1"
  pkt nop, nop, nop, "sw s8, 0(s9)"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

# u mode, every fault in one pass, each trap returning to the next packet
  .balign 512
user_code:
  pkt nop, nop, nop, "lw a0, 0(s2)"
u_store_ro:
  pkt "addi a1, x0, 1", "addi a2, x0, 2", "mul a3, s7, s7", "sw s7, 4(s2)"
  pkt nop, nop, nop, "sw s7, 8(s3)"
u_load_wo:
  pkt "addi a1, x0, 3", "addi a2, x0, 4", "mul a3, s7, s2", "lw a4, 8(s3)"
u_load_none:
  pkt nop, nop, nop, "lw a4, 0(s4)"
u_store_none:
  pkt nop, nop, nop, "sh s7, 2(s4)"
u_lr_wo:
  pkt nop, nop, nop, "lr.w a4, (s3)"
u_lr_none:
  pkt nop, nop, nop, "lr.w a4, (s4)"
  pkt nop, nop, nop, "lr.w a5, (s2)"
u_sc_ro:
  pkt nop, nop, nop, "sc.w a6, s7, (s2)"
u_sc_none:
  pkt nop, nop, nop, "sc.w a6, s7, (s4)"
u_load_unmatched:
  pkt "addi a1, x0, 5", nop, nop, "lw a4, 0(s5)"
u_store_unmatched:
  pkt nop, "addi a2, x0, 6", nop, "sw s7, 0x10(s5)"
u_misaligned:
  pkt nop, nop, nop, "sw s7, 1(s2)"

# fetch from a region without execute, then from no region, each resumed in m mode
  li32 s9, trap_resume
  li32 s10, after_no_exec
  pkt nop, nop, nop, "sw s10, 0(s9)"
  pkt nop, nop, nop, "jal ra, no_exec"
user_fetch:
  li32 s9, trap_resume
  li32 s10, after_user
  pkt nop, nop, nop, "sw s10, 0(s9)"
  li32 s8, unmapped_code
  pkt nop, nop, nop, "jalr x0, 0(s8)"

  .balign 512
no_exec:
  pkt "addi a6, x0, 0x77"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
  .balign 256
unmapped_code:
  pkt "addi a6, x0, 0x78"
  pkt nop, nop, nop, "jalr x0, 0(ra)"
  .balign 256

  trap_recorder
  test_end

  .data
  .balign 16
done_flag:
  .word 0
  .balign 256
area_ro:
  .word 0xF000, 0xF004, 0xF008, 0xF00C, 0xF010, 0xF014, 0xF018, 0xF01C
  .balign 256
area_wo:
  .word 0xB000, 0xB004, 0xB008, 0xB00C, 0xB010, 0xB014, 0xB018, 0xB01C
  .balign 256
area_none:
  .word 0xE000, 0xE004, 0xE008, 0xE00C, 0xE010, 0xE014, 0xE018, 0xE01C
