.include "dkd_lrsc_count.inc"

# context 3 flushes the whole cache over and over
disturb_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
flush:
  pkt nop, nop, nop, "dflushall"
  pkt nop, nop, nop, "jal x0, flush"
