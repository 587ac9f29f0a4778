.include "dkd_test.inc"

  test_begin

  .text
test_main:
  li32 s0, bypass_data
  li32 s1, 0x13579bdf

# alu result to alu operands at distances 1 to 5
  li32 a1, 0x00001123
  pkt "addi a2, a1, 1", nop, nop, nop
  pkt "sub a5, a2, s1", nop, nop, nop
  check_eq a5, 0xeca87545
  li32 a1, 0x00002123
  pkt "addi a2, a1, 2", nop, nop, nop
  pkt "sub a5, s1, a2", nop, nop, nop
  check_eq a5, 0x13577aba
  li32 a1, 0x00003123
  pkt "addi a2, a1, 3", nop, nop, nop
  pkt nop, "sub a5, a2, s1", nop, nop
  check_eq a5, 0xeca89547
  li32 a1, 0x00004123
  pkt "addi a2, a1, 4", nop, nop, nop
  pkt nop, "sub a5, s1, a2", nop, nop
  check_eq a5, 0x13575ab8
  li32 a1, 0x00005123
  pkt nop, "addi a2, a1, 5", nop, nop
  pkt "sub a5, a2, s1", nop, nop, nop
  check_eq a5, 0xeca8b549
  li32 a1, 0x00006123
  pkt nop, "addi a2, a1, 6", nop, nop
  pkt "sub a5, s1, a2", nop, nop, nop
  check_eq a5, 0x13573ab6
  li32 a1, 0x00007123
  pkt nop, "addi a2, a1, 7", nop, nop
  pkt nop, "sub a5, a2, s1", nop, nop
  check_eq a5, 0xeca8d54b
  li32 a1, 0x00008123
  pkt nop, "addi a2, a1, 8", nop, nop
  pkt nop, "sub a5, s1, a2", nop, nop
  check_eq a5, 0x13571ab4
  li32 a1, 0x00009123
  pkt "addi a2, a1, 9", nop, nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt "sub a5, a2, s1", nop, nop, nop
  check_eq a5, 0xeca8f54d
  li32 a1, 0x0000a123
  pkt "addi a2, a1, 10", nop, nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt "sub a5, s1, a2", nop, nop, nop
  check_eq a5, 0x1356fab2
  li32 a1, 0x0000b123
  pkt "addi a2, a1, 11", nop, nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt nop, "sub a5, a2, s1", nop, nop
  check_eq a5, 0xeca9154f
  li32 a1, 0x0000c123
  pkt "addi a2, a1, 12", nop, nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt nop, "sub a5, s1, a2", nop, nop
  check_eq a5, 0x1356dab0
  li32 a1, 0x0000d123
  pkt nop, "addi a2, a1, 13", nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt "sub a5, a2, s1", nop, nop, nop
  check_eq a5, 0xeca93551
  li32 a1, 0x0000e123
  pkt nop, "addi a2, a1, 14", nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt "sub a5, s1, a2", nop, nop, nop
  check_eq a5, 0x1356baae
  li32 a1, 0x0000f123
  pkt nop, "addi a2, a1, 15", nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt nop, "sub a5, a2, s1", nop, nop
  check_eq a5, 0xeca95553
  li32 a1, 0x00010123
  pkt nop, "addi a2, a1, 16", nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt nop, "sub a5, s1, a2", nop, nop
  check_eq a5, 0x13569aac
  li32 a1, 0x00011123
  pkt "addi a2, a1, 17", nop, nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt "sub a5, a2, s1", nop, nop, nop
  check_eq a5, 0xeca97555
  li32 a1, 0x00012123
  pkt "addi a2, a1, 18", nop, nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt "sub a5, s1, a2", nop, nop, nop
  check_eq a5, 0x13567aaa
  li32 a1, 0x00013123
  pkt "addi a2, a1, 19", nop, nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt nop, "sub a5, a2, s1", nop, nop
  check_eq a5, 0xeca99557
  li32 a1, 0x00014123
  pkt "addi a2, a1, 20", nop, nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt nop, "sub a5, s1, a2", nop, nop
  check_eq a5, 0x13565aa8
  li32 a1, 0x00015123
  pkt nop, "addi a2, a1, 21", nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt "sub a5, a2, s1", nop, nop, nop
  check_eq a5, 0xeca9b559
  li32 a1, 0x00016123
  pkt nop, "addi a2, a1, 22", nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt "sub a5, s1, a2", nop, nop, nop
  check_eq a5, 0x13563aa6
  li32 a1, 0x00017123
  pkt nop, "addi a2, a1, 23", nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt nop, "sub a5, a2, s1", nop, nop
  check_eq a5, 0xeca9d55b
  li32 a1, 0x00018123
  pkt nop, "addi a2, a1, 24", nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt nop, "sub a5, s1, a2", nop, nop
  check_eq a5, 0x13561aa4
  li32 a1, 0x00019123
  pkt "addi a2, a1, 25", nop, nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt nop, "addi a3, x0, 2", nop, nop
  pkt "sub a5, a2, s1", nop, nop, nop
  check_eq a5, 0xeca9f55d
  li32 a1, 0x0001a123
  pkt "addi a2, a1, 26", nop, nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt nop, "addi a3, x0, 2", nop, nop
  pkt "sub a5, s1, a2", nop, nop, nop
  check_eq a5, 0x1355faa2
  li32 a1, 0x0001b123
  pkt "addi a2, a1, 27", nop, nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt nop, "sub a5, a2, s1", nop, nop
  check_eq a5, 0xecaa155f
  li32 a1, 0x0001c123
  pkt "addi a2, a1, 28", nop, nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt nop, "sub a5, s1, a2", nop, nop
  check_eq a5, 0x1355daa0
  li32 a1, 0x0001d123
  pkt nop, "addi a2, a1, 29", nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt nop, "addi a3, x0, 2", nop, nop
  pkt "sub a5, a2, s1", nop, nop, nop
  check_eq a5, 0xecaa3561
  li32 a1, 0x0001e123
  pkt nop, "addi a2, a1, 30", nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt nop, "addi a3, x0, 2", nop, nop
  pkt "sub a5, s1, a2", nop, nop, nop
  check_eq a5, 0x1355ba9e
  li32 a1, 0x0001f123
  pkt nop, "addi a2, a1, 31", nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt nop, "sub a5, a2, s1", nop, nop
  check_eq a5, 0xecaa5563
  li32 a1, 0x00020123
  pkt nop, "addi a2, a1, 32", nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt nop, "sub a5, s1, a2", nop, nop
  check_eq a5, 0x13559a9c
  li32 a1, 0x00021123
  pkt "addi a2, a1, 33", nop, nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt nop, "addi a3, x0, 2", nop, nop
  pkt nop, "addi a4, x0, 3", nop, nop
  pkt "sub a5, a2, s1", nop, nop, nop
  check_eq a5, 0xecaa7565
  li32 a1, 0x00022123
  pkt "addi a2, a1, 34", nop, nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt nop, "addi a3, x0, 2", nop, nop
  pkt nop, "addi a4, x0, 3", nop, nop
  pkt "sub a5, s1, a2", nop, nop, nop
  check_eq a5, 0x13557a9a
  li32 a1, 0x00023123
  pkt "addi a2, a1, 35", nop, nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt "addi a4, x0, 3", nop, nop, nop
  pkt nop, "sub a5, a2, s1", nop, nop
  check_eq a5, 0xecaa9567
  li32 a1, 0x00024123
  pkt "addi a2, a1, 36", nop, nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt "addi a4, x0, 3", nop, nop, nop
  pkt nop, "sub a5, s1, a2", nop, nop
  check_eq a5, 0x13555a98
  li32 a1, 0x00025123
  pkt nop, "addi a2, a1, 37", nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt nop, "addi a3, x0, 2", nop, nop
  pkt nop, "addi a4, x0, 3", nop, nop
  pkt "sub a5, a2, s1", nop, nop, nop
  check_eq a5, 0xecaab569
  li32 a1, 0x00026123
  pkt nop, "addi a2, a1, 38", nop, nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt nop, "addi a3, x0, 2", nop, nop
  pkt nop, "addi a4, x0, 3", nop, nop
  pkt "sub a5, s1, a2", nop, nop, nop
  check_eq a5, 0x13553a96
  li32 a1, 0x00027123
  pkt nop, "addi a2, a1, 39", nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt "addi a4, x0, 3", nop, nop, nop
  pkt nop, "sub a5, a2, s1", nop, nop
  check_eq a5, 0xecaad56b
  li32 a1, 0x00028123
  pkt nop, "addi a2, a1, 40", nop, nop
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt "addi a4, x0, 3", nop, nop, nop
  pkt nop, "sub a5, s1, a2", nop, nop
  check_eq a5, 0x13551a94

# alu result to the mac, the store data, the load address and a branch
  li32 a1, 0x00000041
  pkt "addi a2, a1, 2", nop, nop, nop
  pkt nop, nop, "mul a3, a2, a2", nop
  check_eq a3, 0x00001189
  pkt nop, "addi a2, a1, 3", nop, nop
  pkt nop, nop, nop, "sw a2, 0(s0)"
  pkt nop, nop, nop, "lw a4, 0(s0)"
  check_eq a4, 0x00000044
  pkt "addi a2, s0, 8", nop, nop, nop
  pkt nop, nop, nop, "sw a1, 0(a2)"
  pkt nop, nop, nop, "lw a4, 8(s0)"
  check_eq a4, 0x00000041
  pkt nop, "addi a2, s0, 8", nop, nop
  pkt nop, nop, nop, "lw a4, 0(a2)"
  check_eq a4, 0x00000041
  pkt "addi a2, x0, 5", nop, nop, nop
  pkt nop, "addi a6, x0, 5", nop, nop
  pkt nop, nop, nop, "beq a2, a6, .Lbranch_ok1"
  pkt nop, nop, nop, "jal x0, test_fail"
.Lbranch_ok1:
  pkt nop, "addi a2, x0, 6", nop, nop
  pkt nop, nop, nop, "bne a2, a6, .Lbranch_ok2"
  pkt nop, nop, nop, "jal x0, test_fail"
.Lbranch_ok2:

# load result to every position at distances 1 to 4
  li32 a1, 0x11111111
  pkt nop, nop, nop, "sw a1, 16(s0)"
  li32 a1, 0x80000000
  pkt nop, nop, nop, "sw a1, 20(s0)"
  li32 a1, 0x7fffffff
  pkt nop, nop, nop, "sw a1, 24(s0)"
  li32 a1, 0xcafef00d
  pkt nop, nop, nop, "sw a1, 28(s0)"
  pkt nop, nop, nop, "lw a2, 20(s0)"
  pkt "xor a5, a2, s1", nop, nop, nop
  check_eq a5, 0x93579bdf
  pkt nop, nop, nop, "lw a2, 24(s0)"
  pkt nop, "xor a5, a2, s1", nop, nop
  check_eq a5, 0x6ca86420
  pkt nop, nop, nop, "lw a2, 28(s0)"
  pkt nop, nop, "mul a5, a2, s1", nop
  check_eq a5, 0xbad5fa53
  pkt nop, nop, nop, "lw a2, 16(s0)"
  pkt nop, nop, nop, "sw a2, 32(s0)"
  pkt nop, nop, nop, "lw a5, 32(s0)"
  check_eq a5, 0x11111111
  pkt nop, nop, nop, "lw a2, 24(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "xor a5, a2, s1", nop, nop, nop
  check_eq a5, 0x6ca86420
  pkt nop, nop, nop, "lw a2, 28(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt nop, "xor a5, a2, s1", nop, nop
  check_eq a5, 0xd9a96bd2
  pkt nop, nop, nop, "lw a2, 16(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt nop, nop, "mul a5, a2, s1", nop
  check_eq a5, 0x42fa28cf
  pkt nop, nop, nop, "lw a2, 20(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt nop, nop, nop, "sw a2, 32(s0)"
  pkt nop, nop, nop, "lw a5, 32(s0)"
  check_eq a5, 0x80000000
  pkt nop, nop, nop, "lw a2, 28(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "xor a5, a2, s1", nop, nop, nop
  check_eq a5, 0xd9a96bd2
  pkt nop, nop, nop, "lw a2, 16(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt nop, "xor a5, a2, s1", nop, nop
  check_eq a5, 0x02468ace
  pkt nop, nop, nop, "lw a2, 20(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt nop, nop, "mul a5, a2, s1", nop
  check_eq a5, 0x80000000
  pkt nop, nop, nop, "lw a2, 24(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt nop, nop, nop, "sw a2, 32(s0)"
  pkt nop, nop, nop, "lw a5, 32(s0)"
  check_eq a5, 0x7fffffff
  pkt nop, nop, nop, "lw a2, 16(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt "xor a5, a2, s1", nop, nop, nop
  check_eq a5, 0x02468ace
  pkt nop, nop, nop, "lw a2, 20(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt nop, "xor a5, a2, s1", nop, nop
  check_eq a5, 0x93579bdf
  pkt nop, nop, nop, "lw a2, 24(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt nop, nop, "mul a5, a2, s1", nop
  check_eq a5, 0x6ca86421
  pkt nop, nop, nop, "lw a2, 28(s0)"
  pkt "addi a3, x0, 0", nop, nop, nop
  pkt "addi a4, x0, 1", nop, nop, nop
  pkt "addi a3, x0, 2", nop, nop, nop
  pkt nop, nop, nop, "sw a2, 32(s0)"
  pkt nop, nop, nop, "lw a5, 32(s0)"
  check_eq a5, 0xcafef00d

# pointer chase, each load address comes from the previous load
  li32 a1, bypass_data + 48
  pkt nop, nop, nop, "sw a1, 44(s0)"
  li32 a1, bypass_data + 52
  pkt nop, nop, nop, "sw a1, 48(s0)"
  li32 a1, 0x5a5a1234
  pkt nop, nop, nop, "sw a1, 52(s0)"
  pkt nop, nop, nop, "lw a2, 44(s0)"
  pkt nop, nop, nop, "lw a3, 0(a2)"
  pkt nop, nop, nop, "lw a4, 0(a3)"
  check_eq a4, 0x5a5a1234

# multiply result to every position at distances 1 to 3
  li32 a1, 0x00012345
  pkt nop, nop, "mulhu a2, a1, s1", nop
  pkt "addi a5, a2, 1", nop, nop, nop
  check_eq a5, 0x00001602
  pkt nop, nop, "mulhu a2, a1, s1", nop
  pkt nop, nop, "mul a5, a2, a2", nop
  check_eq a5, 0x01e42c01
  pkt nop, nop, "mulhu a2, a1, s1", nop
  pkt nop, nop, nop, "sw a2, 36(s0)"
  pkt nop, nop, nop, "lw a5, 36(s0)"
  check_eq a5, 0x00001601
  pkt nop, nop, "mul a2, a1, s1", nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt "addi a5, a2, 1", nop, nop, nop
  check_eq a5, 0xcccb801c
  pkt nop, nop, "mul a2, a1, s1", nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, nop, "mul a5, a2, a2", nop
  check_eq a5, 0x72ed02d9
  pkt nop, nop, "mul a2, a1, s1", nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, nop, nop, "sw a2, 36(s0)"
  pkt nop, nop, nop, "lw a5, 36(s0)"
  check_eq a5, 0xcccb801b
  pkt nop, nop, "mulhu a2, a1, s1", nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt "addi a5, a2, 1", nop, nop, nop
  check_eq a5, 0x00001602
  pkt nop, nop, "mulhu a2, a1, s1", nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt nop, nop, "mul a5, a2, a2", nop
  check_eq a5, 0x01e42c01
  pkt nop, nop, "mulhu a2, a1, s1", nop
  pkt nop, "addi a3, x0, 0", nop, nop
  pkt nop, "addi a4, x0, 1", nop, nop
  pkt nop, nop, nop, "sw a2, 36(s0)"
  pkt nop, nop, nop, "lw a5, 36(s0)"
  check_eq a5, 0x00001601

# dependent chain across both alu positions and the mac
  pkt "addi a0, x0, 1", nop, nop, nop
  pkt "addi a0, a0, 1", nop, nop, nop
  pkt nop, "addi a0, a0, 2", nop, nop
  pkt nop, nop, "mul a0, a0, a0", nop
  pkt nop, "addi a0, a0, 4", nop, nop
  pkt "addi a0, a0, 5", nop, nop, nop
  pkt nop, nop, "mul a0, a0, a0", nop
  pkt "addi a0, a0, 7", nop, nop, nop
  pkt nop, "addi a0, a0, 8", nop, nop
  pkt nop, nop, "mul a0, a0, a0", nop
  pkt nop, "addi a0, a0, 10", nop, nop
  pkt "addi a0, a0, 11", nop, nop, nop
  pkt nop, nop, "mul a0, a0, a0", nop
  pkt "addi a0, a0, 13", nop, nop, nop
  pkt nop, "addi a0, a0, 14", nop, nop
  pkt nop, nop, "mulhu a0, a0, s1", nop
  pkt nop, "addi a0, a0, 16", nop, nop
  pkt "addi a0, a0, 17", nop, nop, nop
  pkt nop, nop, "mulhu a0, a0, s1", nop
  pkt "addi a0, a0, 19", nop, nop, nop
  pkt nop, "addi a0, a0, 20", nop, nop
  pkt nop, nop, "mulhu a0, a0, s1", nop
  pkt nop, "addi a0, a0, 22", nop, nop
  pkt "addi a0, a0, 23", nop, nop, nop
  pkt nop, nop, "mulhu a0, a0, s1", nop
  check_eq a0, 0x00002460

# store then load in back-to-back packets
  li32 a1, 0x01020304
  pkt nop, nop, nop, "sw a1, 64(s0)"
  li32 a2, 0x89abcdef
  pkt nop, nop, nop, "sw a2, 64(s0)"
  pkt nop, nop, nop, "lw a3, 64(s0)"
  check_eq a3, 0x89abcdef
  li32 a1, 0x01020304
  pkt nop, nop, nop, "sw a1, 64(s0)"
  li32 a2, 0x89abcdef
  pkt nop, nop, nop, "sw a2, 64(s0)"
  pkt nop, nop, nop, "lb a3, 67(s0)"
  check_eq a3, 0xffffff89
  li32 a1, 0x01020304
  pkt nop, nop, nop, "sw a1, 64(s0)"
  li32 a2, 0x89abcdef
  pkt nop, nop, nop, "sw a2, 64(s0)"
  pkt nop, nop, nop, "lhu a3, 66(s0)"
  check_eq a3, 0x000089ab
  li32 a1, 0x01020304
  pkt nop, nop, nop, "sw a1, 64(s0)"
  li32 a2, 0x0000f00d
  pkt nop, nop, nop, "sh a2, 66(s0)"
  pkt nop, nop, nop, "lw a3, 64(s0)"
  check_eq a3, 0xf00d0304
  li32 a1, 0x01020304
  pkt nop, nop, nop, "sw a1, 64(s0)"
  li32 a2, 0x000000a5
  pkt nop, nop, nop, "sb a2, 65(s0)"
  pkt nop, nop, nop, "lw a3, 64(s0)"
  check_eq a3, 0x0102a504
  li32 a1, 0x01020304
  pkt nop, nop, nop, "sw a1, 64(s0)"
  li32 a2, 0x00000080
  pkt nop, nop, nop, "sb a2, 67(s0)"
  pkt nop, nop, nop, "lb a3, 67(s0)"
  check_eq a3, 0xffffff80
  li32 a1, 0x01020304
  pkt nop, nop, nop, "sw a1, 64(s0)"
  li32 a2, 0x00008001
  pkt nop, nop, nop, "sh a2, 64(s0)"
  pkt nop, nop, nop, "lh a3, 64(s0)"
  check_eq a3, 0xffff8001
  li32 a1, 0x01020304
  pkt nop, nop, nop, "sw a1, 64(s0)"
  li32 a2, 0x0000007e
  pkt nop, nop, nop, "sb a2, 66(s0)"
  pkt nop, nop, nop, "lhu a3, 66(s0)"
  check_eq a3, 0x0000017e

# four stores fill the store buffer, then loads of each
  pkt "addi a1, x0, 100", nop, nop, nop
  pkt "addi a2, x0, 101", nop, nop, nop
  pkt "addi a3, x0, 102", nop, nop, nop
  pkt "addi a4, x0, 103", nop, nop, nop
  pkt nop, nop, nop, "sw a1, 80(s0)"
  pkt nop, nop, nop, "sw a2, 84(s0)"
  pkt nop, nop, nop, "sw a3, 88(s0)"
  pkt nop, nop, nop, "sw a4, 92(s0)"
  pkt "addi a5, x0, 104", nop, nop, nop
  pkt nop, nop, nop, "sw a5, 96(s0)"
  pkt nop, nop, nop, "lw a6, 80(s0)"
  check_eq a6, 0x00000064
  pkt nop, nop, nop, "lw a6, 84(s0)"
  check_eq a6, 0x00000065
  pkt nop, nop, nop, "lw a6, 88(s0)"
  check_eq a6, 0x00000066
  pkt nop, nop, nop, "lw a6, 92(s0)"
  check_eq a6, 0x00000067
  pkt nop, nop, nop, "lw a6, 96(s0)"
  check_eq a6, 0x00000068

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end

  .data
  .balign 16
bypass_data:
  .space 128
