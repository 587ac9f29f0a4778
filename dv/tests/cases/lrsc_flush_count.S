.include "dkd_lrsc_count.inc"

# context 3 flushes the counter's line over and over
disturb_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s0, COUNTER
flush:
  pkt nop, nop, nop, "dflush s0"
  pkt nop, nop, nop, "jal x0, flush"
