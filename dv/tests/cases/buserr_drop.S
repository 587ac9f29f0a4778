.include "dkd_test.inc"
.include "dkd_thread.inc"

  test_begin

.equ GO, DKD_DEV_BASE + 0x2300

# the testbench answers accesses of the first cacheable line with SLVERR and
# stalls every refill read of MSHR 0, so the drains of the three workers wait
# on one refill and are dropped in one cycle
  .text
test_main:
  li32 s0, err_line
  li32 s1, worker
  li32 s3, GO
  li32 s9, DKD_SYS_BASE
  pkt nop, nop, nop, "sw x0, 0(s3)"
  pkt nop, nop, nop, "fence"

# workers in contexts 1 to 3, each with its own words of the line
  pkt "addi a1, x0, 0"
  pkt nop, nop, nop, "tcreate s4, s1, a1, 2"
  pkt "addi a1, x0, 16"
  pkt nop, nop, nop, "tcreate s5, s1, a1, 2"
  pkt "addi a1, x0, 32"
  pkt nop, nop, nop, "tcreate s6, s1, a1, 2"
  spin 40
  pkt "addi a2, x0, 1"
  pkt nop, nop, nop, "sw a2, 0(s3)"

# device writes with error responses while the drops are reported
  li32 s7, DKD_TB_ERR_BASE
  spin 80
  pkt "addi s8, x0, 96"
dev_loop:
  pkt "addi s8, s8, -1", nop, nop, "sw s8, 0(s7)"
  pkt nop, nop, nop, "bne s8, x0, dev_loop"
  pkt nop, nop, nop, "fence"

# every context has its bit once all stores are gone
  pkt nop, nop, nop, "tjoin s4"
  pkt nop, nop, nop, "tjoin s5"
  pkt nop, nop, nop, "tjoin s6"
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s9)"
  check_eq a0, 0xF
  pkt "addi a1, x0, 0xF"
  pkt nop, nop, nop, "sw a1, DKD_SR_BUSERR(s9)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s9)"
  check_eq a0, 0

# three dropped stores of one context leave the youngest address
  pkt nop, nop, nop, "sw s3, 4(s0)"
  pkt nop, nop, nop, "sw s3, 8(s0)"
  pkt nop, nop, nop, "sw s3, 12(s0)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR(s9)"
  check_eq a0, 1
  pkt nop, nop, nop, "lw a0, DKD_SR_BUSERR_ADDR(s9)"
  check_eq a0, err_line + 12
  pkt nop, nop, nop, "jal x0, test_pass"

# a0 is the word offset in the line
worker:
  li32 t0, dkd_unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s0, err_line
  li32 s3, GO
  pkt "add s0, s0, a0"
worker_wait:
  pkt nop, nop, nop, "lw a1, 0(s3)"
  pkt nop, nop, nop, "beq a1, x0, worker_wait"
  pkt nop, nop, nop, "sw a1, 0(s0)"
  pkt nop, nop, nop, "sw a0, 4(s0)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "texit"

  test_end

  .section .cached, "aw"
  .balign 64
err_line:
  .space 64
