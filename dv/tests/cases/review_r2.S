.include "dkd_test.inc"

  test_begin

.equ DONE1, DKD_DEV_BASE + 0x2100
.equ ROUNDS, 16

# context 1 is started at 0x100 by the testbench
  .section .text.boot, "ax"
  .balign 256
  pkt nop, nop, nop, "jal x0, ctx1_main"
  .text

# device stores followed at once by device loads of the same and of other
# addresses. each value is new, so a load answered before the store reached
# the device, or from the store buffer without the device, returns a stale
# value or misses the device's merge of the narrow stores
.macro store_then_load base
  pkt "add s2, s2, s4"
  pkt nop, nop, nop, "sw s2, 0(\base)"
  pkt nop, nop, nop, "lw a0, 0(\base)"
  pkt "add s3, s2, s4", nop, nop, "bne a0, s2, device_stale"
  pkt nop, nop, nop, "sw s3, 4(\base)"
  pkt nop, nop, nop, "lw a0, 0(\base)"
  pkt nop, nop, nop, "lw a1, 4(\base)"
  pkt nop, nop, nop, "bne a0, s2, device_stale"
  pkt nop, nop, nop, "bne a1, s3, device_stale"
  pkt nop, nop, nop, "sb s3, 1(\base)"
  pkt nop, nop, nop, "lw a0, 0(\base)"
  pkt "andi a2, s3, 0xFF"
  pkt "slli a2, a2, 8", "lui a3, 0xFFFF0"
  pkt "addi a3, a3, 0xFF", nop, nop, "sh s2, 6(\base)"
  pkt "and a3, s2, a3", nop, nop, "lhu a1, 6(\base)"
  pkt "or a2, a2, a3", "slli a4, s2, 16"
  pkt "srli a4, a4, 16"
  pkt nop, nop, nop, "bne a0, a2, device_stale"
  pkt nop, nop, nop, "bne a1, a4, device_stale"
.endm

.macro rounds base
  li32 s2, 0x13572468
  li32 s4, 0x01F2E3D5
  pkt "addi s6, x0, ROUNDS"
.Lround\@:
  store_then_load \base
  pkt "addi s6, s6, -1"
  pkt nop, nop, nop, "bne s6, x0, .Lround\@"
.endm

  .text
test_main:
  li32 s1, DKD_DEV_BASE + 0x4000
  rounds s1

  li32 s9, DONE1
  pkt "addi s8, x0, 1000"
wait_done:
  pkt "addi s8, s8, -1", nop, nop, "lw a0, 0(s9)"
  pkt nop, nop, nop, "bne a0, x0, primary_done"
  pkt nop, nop, nop, "bne s8, x0, wait_done"
  pkt "addi t5, x0, 0x7E0", nop, nop, "jal x0, test_fail"
primary_done:
  check_eq a0, 1
  pkt nop, nop, nop, "jal x0, test_pass"

device_stale:
  pkt "addi t5, x0, 0x7E1", nop, nop, "jal x0, test_fail"

ctx1_main:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s1, DKD_DEV_BASE + 0x5000
  rounds s1
  pkt "addi a0, x0, 1", "lui s11, %hi(DONE1)"
  pkt "addi s11, s11, %lo(DONE1)"
  pkt nop, nop, nop, "sw a0, 0(s11)"
ctx1_idle:
  pkt nop, nop, nop, "jal x0, ctx1_idle"

  test_end
