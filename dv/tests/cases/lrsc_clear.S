.include "dkd_test.inc"
.include "dkd_thread.inc"

  test_begin

.equ DBG_CTRL1, DKD_SYS_BASE + DKD_SR_DBG_CTRL + 0x100
.equ DBG_PC1, DBG_CTRL1 + 8

# flag words
.equ READY, 0
.equ GO, 4
.equ GO2, 8
.equ RESULT, 12
.equ DONE, 16

# every case writes the word from another context first, then takes the
# reservation, and ends with an sc.w after the event that must fail and
# leave the other context's value in place
  .text
test_main:
  li32 s0, word
  li32 s1, flags
  li32 s9, DKD_SYS_BASE
  li32 t0, handler
  pkt nop, nop, nop, "csrw mtvec, t0"

# an sc.w after its own lr.w succeeds
  pkt nop, nop, nop, "lr.w a0, (s0)"
  pkt "addi a2, x0, 0x11"
  pkt nop, nop, nop, "sc.w a1, a2, (s0)"
  check_eq a1, 0
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_eq a0, 0x11

# trap entry: the handler's sc.w fails, for a d-tcm and a cacheable word
  pkt "addi a0, x0, 0x21"
  li32 t0, store_word
  pkt nop, nop, nop, "jal ra, other_writes"
  pkt nop, nop, nop, "lr.w a0, (s0)"
  check_eq a0, 0x21
  pkt "addi s11, x0, 1"
  pkt nop, nop, nop, "ecall"
  check_eq s10, 1
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_eq a0, 0x21

  li32 s0, cached_word
  pkt "addi a0, x0, 0x22"
  li32 t0, store_cached
  pkt nop, nop, nop, "jal ra, other_writes"
  pkt nop, nop, nop, "lr.w a0, (s0)"
  check_eq a0, 0x22
  pkt "addi s11, x0, 1"
  pkt nop, nop, nop, "ecall"
  check_eq s10, 1
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_eq a0, 0x22
  li32 s0, word

# trap return: the handler takes the reservation, the sc.w after mret fails
  pkt "addi a0, x0, 0x31"
  li32 t0, store_word
  pkt nop, nop, nop, "jal ra, other_writes"
  pkt "addi s11, x0, 2"
  pkt nop, nop, nop, "ecall"
  check_eq s10, 0x31
  pkt "addi a2, x0, 0x3F"
  pkt nop, nop, nop, "sc.w a1, a2, (s0)"
  check_eq a1, 1
  pkt nop, nop, nop, "lw a0, 0(s0)"
  check_eq a0, 0x31

# tcreate into a free context: the thread after the one that took the
# reservation in context 1
  pkt "addi a0, x0, 0x41"
  pkt nop, nop, nop, "sw a0, 0(s0)"
  pkt nop, nop, nop, "fence"
  li32 t0, take_resv
  pkt nop, nop, nop, "tcreate s4, t0, x0, 2"
  pkt nop, nop, nop, "tjoin s4"
  li32 t0, try_sc
  pkt nop, nop, nop, "tcreate s4, t0, x0, 2"
  pkt nop, nop, nop, "tjoin s4"
  load_check a0, RESULT, s1, 1
  load_check a0, 0, s0, 0x41

# start from the ready queue at an exit: contexts 2 and 3 are kept busy, so
# the queued thread starts in context 1 when its holder exits
  pkt "addi a0, x0, 0x51"
  pkt nop, nop, nop, "sw a0, 0(s0)"
  pkt nop, nop, nop, "sw x0, READY(s1)"
  pkt nop, nop, nop, "sw x0, GO(s1)"
  pkt nop, nop, nop, "sw x0, GO2(s1)"
  pkt nop, nop, nop, "sw x0, RESULT(s1)"
  pkt nop, nop, nop, "fence"
  li32 t0, take_resv_wait
  pkt nop, nop, nop, "tcreate s4, t0, x0, 2"
  li32 t0, busy
  pkt nop, nop, nop, "tcreate s5, t0, x0, 2"
  pkt nop, nop, nop, "tcreate s6, t0, x0, 2"
  pkt "addi s11, x0, 1"
  wait_word s11, READY, s1, 0x7E1
  li32 t0, try_sc
  pkt nop, nop, nop, "tcreate s7, t0, x0, 2"
  pkt nop, nop, nop, "lw a0, DKD_SR_RQ_COUNT(s9)"
  check_eq a0, 1
  pkt nop, nop, nop, "sw s11, GO(s1)"
  pkt nop, nop, nop, "tjoin s7"
  load_check a0, RESULT, s1, 1
  load_check a0, 0, s0, 0x51
  pkt nop, nop, nop, "sw s11, GO2(s1)"
  pkt nop, nop, nop, "tjoin s4"
  pkt nop, nop, nop, "tjoin s5"
  pkt nop, nop, nop, "tjoin s6"

# start through the debug registers: context 1 is halted while free, given
# a pc and resumed
  pkt "addi a0, x0, 0x61"
  pkt nop, nop, nop, "sw a0, 0(s0)"
  pkt nop, nop, nop, "sw x0, RESULT(s1)"
  pkt nop, nop, nop, "fence"
  li32 t0, take_resv
  pkt nop, nop, nop, "tcreate s4, t0, x0, 2"
  pkt nop, nop, nop, "tjoin s4"
  li32 s3, DBG_CTRL1
  pkt nop, nop, nop, "sw s11, 0(s3)"
  wait_state 1, DKD_CTX_HALT, 0x7E2
  li32 t0, debug_entry
  pkt nop, nop, nop, "sw t0, DBG_PC1 - DBG_CTRL1(s3)"
  pkt "addi t0, x0, 2"
  pkt nop, nop, nop, "sw t0, 0(s3)"
  wait_word s11, DONE, s1, 0x7E3
  load_check a0, RESULT, s1, 1
  load_check a0, 0, s0, 0x61
  pkt nop, nop, nop, "jal x0, test_pass"

# context 1 writes a0 with the thread at t0
other_writes:
  pkt nop, nop, nop, "tcreate s4, t0, a0, 2"
  pkt nop, nop, nop, "tjoin s4"
  pkt nop, nop, nop, "jalr x0, 0(ra)"

# s11 1: sc.w into s10, 2: lr.w into s10, then back past the ecall
handler:
  pkt "addi t0, x0, 1"
  pkt nop, nop, nop, "bne s11, t0, handler_lr"
  pkt "addi t1, x0, 0x2F"
  pkt nop, nop, nop, "sc.w s10, t1, (s0)"
  pkt nop, nop, nop, "jal x0, handler_return"
handler_lr:
  pkt nop, nop, nop, "lr.w s10, (s0)"
handler_return:
  pkt nop, nop, nop, "csrr t0, mepc"
  pkt "addi t0, t0, 16"
  pkt nop, nop, nop, "csrw mepc, t0"
  pkt nop, nop, nop, "mret"

# threads
store_word:
  li32 t0, word
  pkt nop, nop, nop, "sw a0, 0(t0)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "texit"

store_cached:
  li32 t0, cached_word
  pkt nop, nop, nop, "sw a0, 0(t0)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "texit"

take_resv:
  li32 t0, word
  pkt nop, nop, nop, "lr.w t1, (t0)"
  pkt nop, nop, nop, "texit"

take_resv_wait:
  li32 t0, word
  li32 t2, flags
  pkt nop, nop, nop, "lr.w t1, (t0)"
  pkt "addi t3, x0, 1"
  pkt nop, nop, nop, "sw t3, READY(t2)"
  wait_word t3, GO, t2, 0x7E4
  pkt nop, nop, nop, "texit"

busy:
  li32 t2, flags
  pkt "addi t3, x0, 1"
  wait_word t3, GO2, t2, 0x7E5
  pkt nop, nop, nop, "texit"

try_sc:
  li32 t0, word
  li32 t2, flags
  pkt "addi t1, x0, 0x7F"
  pkt nop, nop, nop, "sc.w t3, t1, (t0)"
  pkt nop, nop, nop, "sw t3, RESULT(t2)"
  pkt nop, nop, nop, "fence"
  pkt nop, nop, nop, "texit"

debug_entry:
  li32 t0, word
  li32 t2, flags
  pkt "addi t1, x0, 0x7F"
  pkt nop, nop, nop, "sc.w t3, t1, (t0)"
  pkt nop, nop, nop, "sw t3, RESULT(t2)"
  pkt "addi t3, x0, 1"
  pkt nop, nop, nop, "sw t3, DONE(t2)"
debug_idle:
  pkt nop, nop, nop, "jal x0, debug_idle"

  test_end

  .data
  .balign 16
word:
  .word 0, 0, 0, 0
flags:
  .word 0, 0, 0, 0, 0, 0, 0, 0

  .section .cached, "aw"
  .balign 64
cached_word:
  .word 0, 0, 0, 0
