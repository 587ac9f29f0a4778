.include "dkd_lrsc_count.inc"

# context 3 loads five other lines of the counter's set in turn, so the
# counter's line is evicted and refilled all through the run
disturb_main:
  li32 t0, unexpected_trap
  pkt nop, nop, nop, "csrw mtvec, t0"
  li32 s0, COUNTER + SET_STRIDE
  li32 s1, COUNTER + 2 * SET_STRIDE
  li32 s2, COUNTER + 3 * SET_STRIDE
  li32 s3, COUNTER + 4 * SET_STRIDE
  li32 s4, COUNTER + 5 * SET_STRIDE
evict:
  pkt nop, nop, nop, "lw a0, 0(s0)"
  pkt nop, nop, nop, "lw a1, 0(s1)"
  pkt nop, nop, nop, "lw a2, 0(s2)"
  pkt nop, nop, nop, "lw a3, 0(s3)"
  pkt nop, nop, nop, "lw a4, 0(s4)"
  pkt nop, nop, nop, "jal x0, evict"
