.include "dkd_test.inc"

# the primary runs the rounds in m mode under locked regions and then in u mode,
# and a thread on context 1 runs them again as a secondary. The testbench fails
# the run on any bus request to a granule that the regions deny

.equ DEV_DENIED, DKD_DEV_BASE + 0x5000
.equ DEV_USER_DENIED, DKD_DEV_BASE + 0x5040
.equ DEV_OPEN, DKD_DEV_BASE + 0x4000
.equ DTCM_DMA_DENIED, 0x00030000
.equ CACHED_MISS, 0x80010000
.equ TRAPS_M, 16
.equ TRAPS_U, 20

  test_begin

.macro region n, first, last, permissions
  li32 t0, \first
  pkt nop, nop, nop, "csrw DKD_MPUADDR0 + \n, t0"
  li32 t0, (\last) + (\permissions)
  pkt nop, nop, nop, "csrw DKD_MPUCFG0 + \n, t0"
.endm

# three stores ahead of the fault. The first misses in the d-cache, so the
# others are still buffered when the denied operation reaches wb
.macro older
  pkt "addi gp, gp, 64", nop, nop, "sw s8, 0(gp)"
  pkt "addi s8, s8, 1", nop, nop, "sw s8, 0(s1)"
  pkt nop, nop, nop, "sb s8, 3(s0)"
.endm

# every denial that locked regions make, in either mode
.macro denied_round
  older
  pkt nop, nop, nop, "lw a1, 0(s6)"
  older
  pkt nop, nop, nop, "sw s8, 4(s6)"
  older
  pkt nop, nop, nop, "sb s8, 1(s6)"

  older
  pkt nop, nop, nop, "sb s8, 1(s3)"
  pkt nop, nop, nop, "lw a2, 0(s3)"
  older
  pkt nop, nop, nop, "sh s8, 6(s3)"
  pkt nop, nop, nop, "lw a2, 4(s3)"
  older
  pkt nop, nop, nop, "sc.w a3, s8, (s3)"
  older
  pkt nop, nop, nop, "sb s8, 2(a7)"

  older
  pkt nop, nop, nop, "lw a1, 0(s4)"
  older
  pkt nop, nop, nop, "sw s8, 8(s4)"
  older
  pkt nop, nop, nop, "lr.w a1, (s4)"
  older
  pkt nop, nop, nop, "sc.w a3, s8, (s4)"
  older
  pkt nop, nop, nop, "dflush s4"

  pkt nop, nop, nop, "lw a1, 4(s5)"
  older
  pkt nop, nop, nop, "sb s8, 3(s5)"
  pkt nop, nop, nop, "lw a2, 0(s5)"
  pkt nop, nop, nop, "lr.w a1, (s5)"
  older
  pkt nop, nop, nop, "sc.w a3, s8, (s5)"

# a denied lr.w leaves the reservation of the last one, and takes none itself
  pkt nop, nop, nop, "lr.w a1, (s9)"
  older
  pkt nop, nop, nop, "lr.w a2, (s7)"
  pkt nop, nop, nop, "sc.w a3, s8, (s9)"
  pkt nop, nop, nop, "sc.w a4, s8, (s7)"
  older
  pkt nop, nop, nop, "lw a1, 8(s7)"
  pkt nop, nop, nop, "lw a2, 0(s3)"
.endm

# denials of unlocked regions, in u mode only
.macro user_round
  older
  pkt nop, nop, nop, "sw s8, 0(a5)"
  older
  pkt nop, nop, nop, "lw a1, 4(a5)"
  older
  pkt nop, nop, nop, "sb s8, 2(a6)"
  pkt nop, nop, nop, "lw a2, 0(a6)"
  older
  pkt nop, nop, nop, "sc.w a3, s8, (a6)"
.endm

  .text
test_main:
  li32 a0, 0
  pkt nop, nop, nop, "jal ra, fault_rounds"

# then the same as a secondary, while the primary keeps its slots half busy
  li32 s1, thread_done
  li32 s2, fault_rounds
  li32 s3, 200000
  pkt nop, nop, nop, "tcreate s4, s2, x0, 1"
wait_thread:
  pkt "addi s3, s3, -1", "addi t1, t1, 3", nop, "lw a1, 0(s1)"
  pkt "xor t1, t1, s3", nop, "mul t2, t1, s3"
  pkt "addi t2, t2, 1", nop, nop, "bne a1, x0, thread_ended"
  pkt nop, "addi t1, t1, 1", nop, "bne s3, x0, wait_thread"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
thread_ended:
  check_eq a1, 1
  pkt nop, nop, nop, "tjoin s4"
  pkt nop, nop, nop, "jal x0, test_pass"

# both rounds on the calling context, which returns when called from the
# primary and exits when created as a thread
fault_rounds:
  pkt "addi s10, ra, 0", nop, nop, "csrr t0, mhartid"
  pkt "slli t1, t0, 6"
  li32 t2, ctx_area
  pkt "add s0, t2, t1"
  li32 t2, DEV_OPEN
  pkt "add s1, t2, t1"
  li32 t2, cached_open
  pkt "add s2, t2, t1", "slli t3, t0, 13"
  li32 t2, CACHED_MISS
  pkt "add gp, t2, t3"
  pkt "addi s9, s0, 32"
  li32 s3, rmw_denied
  li32 s4, cached_none
  li32 s5, cached_read
  li32 s6, DEV_DENIED
  li32 s7, write_only
  li32 a5, DEV_USER_DENIED
  li32 a6, rmw_user_denied
  li32 a7, DTCM_DMA_DENIED
  li32 t0, handler
  pkt nop, nop, nop, "csrw mtvec, t0"
  pkt "addi s11, x0, 0", "addi s8, t1, 0"

# locked regions bind both modes, unlocked ones only u mode
  region 0, rmw_denied, rmw_denied, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_L
  region 1, cached_none, cached_none + 32, DKD_MPU_EN + DKD_MPU_L
  region 2, cached_read, cached_read + 32, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_L
  region 3, DEV_DENIED, DEV_DENIED, DKD_MPU_EN + DKD_MPU_L
  region 4, write_only, write_only, DKD_MPU_EN + DKD_MPU_W + DKD_MPU_L
  region 5, DTCM_DMA_DENIED, DTCM_DMA_DENIED, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_L
  region 6, DEV_USER_DENIED, DEV_USER_DENIED, DKD_MPU_EN
  region 7, rmw_user_denied, rmw_user_denied, DKD_MPU_EN + DKD_MPU_R
  region 8, DKD_ITCM_BASE, DKD_ITCM_BASE + 0xFFE0, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_X
  region 9, DKD_DTCM_BASE, DKD_DTCM_BASE + 0x1FFE0, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_W
  region 10, DKD_DEV_BASE, 0x7FFFFFE0, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_W
  region 11, 0x80000000, 0xFFFFFFE0, DKD_MPU_EN + DKD_MPU_R + DKD_MPU_W

  denied_round
  check_eq s11, TRAPS_M

# u mode, back to m mode through ecall
  li32 t0, MSTATUS_MPP
  pkt nop, nop, nop, "csrc mstatus, t0"
  li32 t0, user_rounds
  pkt nop, nop, nop, "csrw mepc, t0"
  pkt nop, nop, nop, "mret"
user_rounds:
  pkt "addi s11, x0, 0"
  denied_round
  user_round
  pkt nop, nop, nop, "ecall"
  check_eq s11, TRAPS_U + 1

# write the open lines back and read them from memory again
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "dflushall"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a1, -64(gp)"
  pkt "addi t0, s8, -1", nop, nop, "lw a2, 4(s5)"
  check_reg a1, t0
  pkt nop, nop, nop, "sw s8, 0(s2)"
  pkt nop, nop, nop, "lw a1, 0(s2)"
  check_reg a1, s8

  pkt nop, nop, nop, "csrr t0, mhartid"
  pkt nop, nop, nop, "bne t0, x0, thread_exit"
  pkt nop, nop, nop, "jalr x0, 0(s10)"
thread_exit:
  li32 t0, thread_done
  pkt "addi t1, x0, 1"
  pkt nop, nop, nop, "sw t1, 0(t0)"
  pkt nop, nop, nop, "texit"

# counts the trap and resumes after the faulting packet, an ecall from u mode
# returns in m mode
handler:
  pkt "addi s11, s11, 1", "addi t4, x0, CAUSE_ECALL_U", nop, "csrr t3, mcause"
  pkt nop, nop, nop, "csrr t5, mepc"
  pkt "addi t5, t5, 16", nop, nop, "bne t3, t4, handler_return"
  li32 t4, MSTATUS_MPP
  pkt nop, nop, nop, "csrs mstatus, t4"
handler_return:
  pkt nop, nop, nop, "csrw mepc, t5"
  pkt nop, nop, nop, "mret"

  test_end

  .data
  .balign 16
thread_done:
  .word 0
  .balign 64
ctx_area:
  .space 64 * 4
  .balign 32
rmw_denied:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444
  .word 0x55555555, 0x66666666, 0x77777777, 0x88888888
write_only:
  .word 0x99999999, 0xAAAAAAAA, 0xBBBBBBBB, 0xCCCCCCCC
  .word 0xDDDDDDDD, 0xEEEEEEEE, 0xFFFFFFFF, 0x12345678
rmw_user_denied:
  .word 0x0F0F0F0F, 0xF0F0F0F0, 0x0F0F0F0F, 0xF0F0F0F0
  .word 0x0F0F0F0F, 0xF0F0F0F0, 0x0F0F0F0F, 0xF0F0F0F0

  .section .cached, "aw"
  .balign 64
cached_open:
  .space 64 * 4
cached_none:
  .word 0xC0DE0000, 0xC0DE0001, 0xC0DE0002, 0xC0DE0003, 0xC0DE0004, 0xC0DE0005, 0xC0DE0006, 0xC0DE0007
  .word 0xC0DE0008, 0xC0DE0009, 0xC0DE000A, 0xC0DE000B, 0xC0DE000C, 0xC0DE000D, 0xC0DE000E, 0xC0DE000F
cached_read:
  .word 0xBEEF0000, 0xBEEF0001, 0xBEEF0002, 0xBEEF0003, 0xBEEF0004, 0xBEEF0005, 0xBEEF0006, 0xBEEF0007
  .word 0xBEEF0008, 0xBEEF0009, 0xBEEF000A, 0xBEEF000B, 0xBEEF000C, 0xBEEF000D, 0xBEEF000E, 0xBEEF000F
