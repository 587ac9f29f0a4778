# register-blocked fir: taps stay in a0-a7, one sample pair is loaded every
# other packet and each pair meets two taps, so slot 2 is busy every cycle and
# slot 3 about half of them
  .text
fir_main:
  li32 s11, fir_samples
  pkt "addi s0, s11, 0", "addi s10, x0, 0", "accclr acc0"
  pkt "lui a0, 0x10002", "lui a1, 0x30004", "accclr acc1"
  pkt "lui a2, 0x50006", "lui a3, 0x70008", "accclr acc2"
  pkt "lui a4, 0x9000A", "lui a5, 0xB000C", "accclr acc3"
  pkt "lui a6, 0xD000E", "lui a7, 0xF0010"
.if FIR_ITERATIONS > 2047
  li32 s2, FIR_ITERATIONS
  pkt "addi s4, x0, 0"
.else
  pkt "addi s2, x0, FIR_ITERATIONS", "addi s4, x0, 0"
.endif
  pkt "addi s5, x0, 0", "addi s8, x0, 0"
  pkt "addi s9, x0, 0", "addi s6, x0, 0"
  pkt "addi s7, x0, 0"

fir_loop:
  pkt nop, nop, "dmac acc0, s6, a0", "lw t0, 0(s0)"
  pkt nop, nop, "dmac acc1, s6, a1", nop
  pkt nop, nop, "dmac acc0, s7, a2", "lw t1, 4(s0)"
  pkt nop, nop, "dmac acc1, s7, a3", nop
  pkt nop, nop, "dmac acc0, t0, a4", "lw t2, 8(s0)"
  pkt nop, nop, "dmac acc1, t0, a5", nop
  pkt nop, nop, "dmac acc0, t1, a6", "lw t3, 12(s0)"
  pkt "xor s4, s4, t0", nop, "dmac acc1, t1, a7", nop
  pkt nop, nop, "dmac acc2, t2, a0", "lw t4, 16(s0)"
  pkt "xor s5, s5, t1", "addi s10, s10, 32", "dmac acc3, t2, a1", nop
  pkt nop, nop, "dmac acc2, t3, a2", "lw t5, 20(s0)"
  pkt "add s8, s8, t2", "andi s10, s10, 0x3E0", "dmac acc3, t3, a3", nop
  pkt nop, nop, "dmac acc2, t4, a4", "lw s6, 24(s0)"
  pkt "add s9, s9, t3", "addi s2, s2, -1", "dmac acc3, t4, a5", nop
  pkt nop, nop, "dmac acc2, t5, a6", "lw s7, 28(s0)"
  pkt "add s0, s11, s10", nop, "dmac acc3, t5, a7", "bne s2, x0, fir_loop"

  pkt nop, nop, "accr s1, acc0"
  pkt nop, nop, "accr s3, acc3"
  pkt nop, nop, nop, "jal x0, test_pass"

  .data
  .balign 1024
fir_samples:
  .set fir_value, 0x00010003
  .rept 256
  .word fir_value
  .set fir_value, (fir_value * 5 + 0x00070001) & 0x7FFF7FFF
  .endr
