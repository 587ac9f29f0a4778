.include "dkd_test.inc"

  test_begin

  .text
test_main:

# add
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "add a0, a1, a2", nop, nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "add a0, a1, a2", nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000003f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000003f)"
  pkt "add a0, a1, a2", nop, nop, nop
  check_eq a0, 0xdeadbf2e
  pkt "lui a1, %hi(0x7fff8000)", "lui a2, %hi(0xc7fde805)"
  pkt "addi a1, a1, %lo(0x7fff8000)", "addi a2, a2, %lo(0xc7fde805)"
  pkt nop, "add a0, a1, a2", nop, nop
  check_eq a0, 0x47fd6805
  pkt "lui a1, %hi(0x7fff8000)", "lui a2, %hi(0x309d6b79)"
  pkt "addi a1, a1, %lo(0x7fff8000)", "addi a2, a2, %lo(0x309d6b79)"
  pkt "add a0, a1, a2", nop, nop, nop
  check_eq a0, 0xb09ceb79
  pkt "lui a1, %hi(0x7fff8000)", "lui a2, %hi(0x80007fff)"
  pkt "addi a1, a1, %lo(0x7fff8000)", "addi a2, a2, %lo(0x80007fff)"
  pkt nop, "add a0, a1, a2", nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x18187993)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x18187993)", "addi a2, a2, %lo(0xffffffff)"
  pkt "add a0, a1, a2", nop, nop, nop
  check_eq a0, 0x18187992
  pkt "lui a1, %hi(0x0000001f)", "lui a2, %hi(0xa26b7f62)"
  pkt "addi a1, a1, %lo(0x0000001f)", "addi a2, a2, %lo(0xa26b7f62)"
  pkt nop, "add a0, a1, a2", nop, nop
  check_eq a0, 0xa26b7f81
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0xa7677796)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0xa7677796)"
  pkt "add a0, a1, a2", nop, nop, nop
  check_eq a0, 0xa767f796
  pkt "lui a1, %hi(0xa66b0d38)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xa66b0d38)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "add a0, a1, a2", nop, nop
  check_eq a0, 0xa66b0d38

# sub
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "sub a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7ffffffe
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "sub a0, a1, a2", nop, nop
  check_eq a0, 0x80000001
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000003f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000003f)"
  pkt "sub a0, a1, a2", nop, nop, nop
  check_eq a0, 0xdeadbeb0
  pkt "lui a1, %hi(0x102b938b)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x102b938b)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, "sub a0, a1, a2", nop, nop
  check_eq a0, 0x902b938c
  pkt "lui a1, %hi(0x99809225)", "lui a2, %hi(0xffff8000)"
  pkt "addi a1, a1, %lo(0x99809225)", "addi a2, a2, %lo(0xffff8000)"
  pkt "sub a0, a1, a2", nop, nop, nop
  check_eq a0, 0x99811225
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x84e55160)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x84e55160)"
  pkt nop, "sub a0, a1, a2", nop, nop
  check_eq a0, 0xfb1b2e9f
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x12345678)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x12345678)"
  pkt "sub a0, a1, a2", nop, nop, nop
  check_eq a0, 0x6dcba988
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, "sub a0, a1, a2", nop, nop
  check_eq a0, 0x9234d678
  pkt "lui a1, %hi(0xd7185dda)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0xd7185dda)", "addi a2, a2, %lo(0x80000000)"
  pkt "sub a0, a1, a2", nop, nop, nop
  check_eq a0, 0x57185dda
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sub a0, a1, a2", nop, nop
  check_eq a0, 0x7fffffff

# sll
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "sll a0, a1, a2", nop, nop, nop
  check_eq a0, 0xfffffffe
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "sll a0, a1, a2", nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000003f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000003f)"
  pkt "sll a0, a1, a2", nop, nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x0000001f)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x0000001f)", "addi a2, a2, %lo(0x00000001)"
  pkt nop, "sll a0, a1, a2", nop, nop
  check_eq a0, 0x0000003e
  pkt "lui a1, %hi(0x62f28d1a)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x62f28d1a)", "addi a2, a2, %lo(0x00000000)"
  pkt "sll a0, a1, a2", nop, nop, nop
  check_eq a0, 0x62f28d1a
  pkt "lui a1, %hi(0x0023b682)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0x0023b682)", "addi a2, a2, %lo(0xffffffe1)"
  pkt nop, "sll a0, a1, a2", nop, nop
  check_eq a0, 0x00476d04
  pkt "lui a1, %hi(0x78511608)", "lui a2, %hi(0xdeadbeef)"
  pkt "addi a1, a1, %lo(0x78511608)", "addi a2, a2, %lo(0xdeadbeef)"
  pkt "sll a0, a1, a2", nop, nop, nop
  check_eq a0, 0x8b040000
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, "sll a0, a1, a2", nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x45100358)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x45100358)", "addi a2, a2, %lo(0x80000000)"
  pkt "sll a0, a1, a2", nop, nop, nop
  check_eq a0, 0x45100358
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x1e34b3f1)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x1e34b3f1)"
  pkt nop, "sll a0, a1, a2", nop, nop
  check_eq a0, 0x00000000

# slt
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "slt a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "slt a0, a1, a2", nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000003f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000003f)"
  pkt "slt a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "slt a0, a1, a2", nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x7fff8000)"
  pkt "slt a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x7fff8000)", "lui a2, %hi(0xdeadbeef)"
  pkt "addi a1, a1, %lo(0x7fff8000)", "addi a2, a2, %lo(0xdeadbeef)"
  pkt nop, "slt a0, a1, a2", nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x6b52b08d)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x6b52b08d)", "addi a2, a2, %lo(0x00000001)"
  pkt "slt a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000020)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000020)"
  pkt nop, "slt a0, a1, a2", nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xcdac6046)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0xcdac6046)", "addi a2, a2, %lo(0xffffffe1)"
  pkt "slt a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000020)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000020)"
  pkt nop, "slt a0, a1, a2", nop, nop
  check_eq a0, 0x00000001

# sltu
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "sltu a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "sltu a0, a1, a2", nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000003f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000003f)"
  pkt "sltu a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "sltu a0, a1, a2", nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80007fff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80007fff)"
  pkt "sltu a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000001)"
  pkt nop, "sltu a0, a1, a2", nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x00000000)"
  pkt "sltu a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "sltu a0, a1, a2", nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x7bd55ee6)", "lui a2, %hi(0x22bfb8e0)"
  pkt "addi a1, a1, %lo(0x7bd55ee6)", "addi a2, a2, %lo(0x22bfb8e0)"
  pkt "sltu a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x2ecdcc0a)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x2ecdcc0a)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, "sltu a0, a1, a2", nop, nop
  check_eq a0, 0x00000001

# xor
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "xor a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7ffffffe
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "xor a0, a1, a2", nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000003f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000003f)"
  pkt "xor a0, a1, a2", nop, nop, nop
  check_eq a0, 0xdeadbed0
  pkt "lui a1, %hi(0xd15b77f2)", "lui a2, %hi(0xdeadbeef)"
  pkt "addi a1, a1, %lo(0xd15b77f2)", "addi a2, a2, %lo(0xdeadbeef)"
  pkt nop, "xor a0, a1, a2", nop, nop
  check_eq a0, 0x0ff6c91d
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x7fff8000)"
  pkt "xor a0, a1, a2", nop, nop, nop
  check_eq a0, 0xa1523eef
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x9a8137e9)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x9a8137e9)"
  pkt nop, "xor a0, a1, a2", nop, nop
  check_eq a0, 0x9a81b7e9
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "xor a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xdeadbeef)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xdeadbeef)"
  pkt nop, "xor a0, a1, a2", nop, nop
  check_eq a0, 0x5eadbeef
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x98b20411)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x98b20411)"
  pkt "xor a0, a1, a2", nop, nop, nop
  check_eq a0, 0x98b28411
  pkt "lui a1, %hi(0x7fff8000)", "lui a2, %hi(0xdeadbeef)"
  pkt "addi a1, a1, %lo(0x7fff8000)", "addi a2, a2, %lo(0xdeadbeef)"
  pkt nop, "xor a0, a1, a2", nop, nop
  check_eq a0, 0xa1523eef

# srl
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "srl a0, a1, a2", nop, nop, nop
  check_eq a0, 0x3fffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "srl a0, a1, a2", nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000003f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000003f)"
  pkt "srl a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x205bc308)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x205bc308)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, "srl a0, a1, a2", nop, nop
  check_eq a0, 0x205bc308
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x80000000)"
  pkt "srl a0, a1, a2", nop, nop, nop
  check_eq a0, 0x80007fff
  pkt "lui a1, %hi(0xffffffe1)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffe1)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srl a0, a1, a2", nop, nop
  check_eq a0, 0xffffffe1
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x00000000)"
  pkt "srl a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00008000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80007fff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80007fff)"
  pkt nop, "srl a0, a1, a2", nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x1799e728)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0x1799e728)", "addi a2, a2, %lo(0xffffffe1)"
  pkt "srl a0, a1, a2", nop, nop, nop
  check_eq a0, 0x0bccf394
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0xdeadbeef)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0xdeadbeef)"
  pkt nop, "srl a0, a1, a2", nop, nop
  check_eq a0, 0x00000000

# sra
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "sra a0, a1, a2", nop, nop, nop
  check_eq a0, 0x3fffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "sra a0, a1, a2", nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000003f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000003f)"
  pkt "sra a0, a1, a2", nop, nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffe1)"
  pkt nop, "sra a0, a1, a2", nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0xffffffe1)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0xffffffe1)", "addi a2, a2, %lo(0x80000000)"
  pkt "sra a0, a1, a2", nop, nop, nop
  check_eq a0, 0xffffffe1
  pkt "lui a1, %hi(0x05713dc6)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x05713dc6)", "addi a2, a2, %lo(0x00000001)"
  pkt nop, "sra a0, a1, a2", nop, nop
  check_eq a0, 0x02b89ee3
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0xffffffff)"
  pkt "sra a0, a1, a2", nop, nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x13446df8)", "lui a2, %hi(0x00007fff)"
  pkt "addi a1, a1, %lo(0x13446df8)", "addi a2, a2, %lo(0x00007fff)"
  pkt nop, "sra a0, a1, a2", nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xe6733cb8)", "lui a2, %hi(0xbcb5d0e3)"
  pkt "addi a1, a1, %lo(0xe6733cb8)", "addi a2, a2, %lo(0xbcb5d0e3)"
  pkt "sra a0, a1, a2", nop, nop, nop
  check_eq a0, 0xfcce6797
  pkt "lui a1, %hi(0xcb138653)", "lui a2, %hi(0x57740511)"
  pkt "addi a1, a1, %lo(0xcb138653)", "addi a2, a2, %lo(0x57740511)"
  pkt nop, "sra a0, a1, a2", nop, nop
  check_eq a0, 0xffffe589

# or
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "or a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "or a0, a1, a2", nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000003f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000003f)"
  pkt "or a0, a1, a2", nop, nop, nop
  check_eq a0, 0xdeadbeff
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000001)"
  pkt nop, "or a0, a1, a2", nop, nop
  check_eq a0, 0x12345679
  pkt "lui a1, %hi(0x6aca8c4a)", "lui a2, %hi(0x07bfc096)"
  pkt "addi a1, a1, %lo(0x6aca8c4a)", "addi a2, a2, %lo(0x07bfc096)"
  pkt "or a0, a1, a2", nop, nop, nop
  check_eq a0, 0x6fffccde
  pkt "lui a1, %hi(0x92a38328)", "lui a2, %hi(0x12345678)"
  pkt "addi a1, a1, %lo(0x92a38328)", "addi a2, a2, %lo(0x12345678)"
  pkt nop, "or a0, a1, a2", nop, nop
  check_eq a0, 0x92b7d778
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x00000001)"
  pkt "or a0, a1, a2", nop, nop, nop
  check_eq a0, 0x80007fff
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, "or a0, a1, a2", nop, nop
  check_eq a0, 0x92345678
  pkt "lui a1, %hi(0xba6bc77c)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0xba6bc77c)", "addi a2, a2, %lo(0xffffffe1)"
  pkt "or a0, a1, a2", nop, nop, nop
  check_eq a0, 0xfffffffd
  pkt "lui a1, %hi(0x94b953ed)", "lui a2, %hi(0xffff8000)"
  pkt "addi a1, a1, %lo(0x94b953ed)", "addi a2, a2, %lo(0xffff8000)"
  pkt nop, "or a0, a1, a2", nop, nop
  check_eq a0, 0xffffd3ed

# and
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "and a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "and a0, a1, a2", nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000003f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000003f)"
  pkt "and a0, a1, a2", nop, nop, nop
  check_eq a0, 0x0000002f
  pkt "lui a1, %hi(0x1572c073)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x1572c073)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, "and a0, a1, a2", nop, nop
  check_eq a0, 0x15728000
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x00000000)"
  pkt "and a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x0000001f)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x0000001f)"
  pkt nop, "and a0, a1, a2", nop, nop
  check_eq a0, 0x0000000f
  pkt "lui a1, %hi(0xffffffe1)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0xffffffe1)", "addi a2, a2, %lo(0xffffffe1)"
  pkt "and a0, a1, a2", nop, nop, nop
  check_eq a0, 0xffffffe1
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80007fff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80007fff)"
  pkt nop, "and a0, a1, a2", nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x57afaba6)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x57afaba6)"
  pkt "and a0, a1, a2", nop, nop, nop
  check_eq a0, 0x57afaba6
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, "and a0, a1, a2", nop, nop
  check_eq a0, 0x7fff8000

# addi
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0x00000000)"
  pkt "addi a3, a1, 0", nop, nop, nop
  check_eq a3, 0x00007fff
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "addi a3, a1, 1", nop, nop
  check_eq a3, 0x00008001
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt "addi a3, a1, -1", nop, nop, nop
  check_eq a3, 0x12345677
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "addi a3, a1, 2047", nop, nop
  check_eq a3, 0x800007ff
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "addi a3, a1, -2048", nop, nop, nop
  check_eq a3, 0x7ffff7ff
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "addi a3, a1, 1365", nop, nop
  check_eq a3, 0x12345bcd
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x00000000)"
  pkt "addi a3, a1, -1366", nop, nop, nop
  check_eq a3, 0x00007aaa

# slti
  pkt "lui a1, %hi(0x0000001f)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x0000001f)", "addi a2, a2, %lo(0x00000000)"
  pkt "slti a3, a1, 0", nop, nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0x0000001f)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x0000001f)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "slti a3, a1, 1", nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0x0000001f)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x0000001f)", "addi a2, a2, %lo(0x00000000)"
  pkt "slti a3, a1, -1", nop, nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0xffffffe1)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffe1)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "slti a3, a1, 2047", nop, nop
  check_eq a3, 0x00000001
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "slti a3, a1, -2048", nop, nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0xffffffe1)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffe1)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "slti a3, a1, 1365", nop, nop
  check_eq a3, 0x00000001
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "slti a3, a1, -1366", nop, nop, nop
  check_eq a3, 0x00000000

# sltiu
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x00000000)"
  pkt "sltiu a3, a1, 0", nop, nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sltiu a3, a1, 1", nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x00000000)"
  pkt "sltiu a3, a1, -1", nop, nop, nop
  check_eq a3, 0x00000001
  pkt "lui a1, %hi(0xffffffe1)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffe1)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sltiu a3, a1, 2047", nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0x00000000)"
  pkt "sltiu a3, a1, -2048", nop, nop, nop
  check_eq a3, 0x00000001
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sltiu a3, a1, 1365", nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "sltiu a3, a1, -1366", nop, nop, nop
  check_eq a3, 0x00000000

# xori
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "xori a3, a1, 0", nop, nop, nop
  check_eq a3, 0xffffffff
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "xori a3, a1, 1", nop, nop
  check_eq a3, 0xffff8001
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0x00000000)"
  pkt "xori a3, a1, -1", nop, nop, nop
  check_eq a3, 0xffff8000
  pkt "lui a1, %hi(0x00000020)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000020)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "xori a3, a1, 2047", nop, nop
  check_eq a3, 0x000007df
  pkt "lui a1, %hi(0xffffffe1)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffe1)", "addi a2, a2, %lo(0x00000000)"
  pkt "xori a3, a1, -2048", nop, nop, nop
  check_eq a3, 0x000007e1
  pkt "lui a1, %hi(0x00000020)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000020)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "xori a3, a1, 1365", nop, nop
  check_eq a3, 0x00000575
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "xori a3, a1, -1366", nop, nop, nop
  check_eq a3, 0xfffffaaa

# ori
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x00000000)"
  pkt "ori a3, a1, 0", nop, nop, nop
  check_eq a3, 0xdeadbeef
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "ori a3, a1, 1", nop, nop
  check_eq a3, 0x00000001
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "ori a3, a1, -1", nop, nop, nop
  check_eq a3, 0xffffffff
  pkt "lui a1, %hi(0x00000020)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000020)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "ori a3, a1, 2047", nop, nop
  check_eq a3, 0x000007ff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "ori a3, a1, -2048", nop, nop, nop
  check_eq a3, 0xffffffff
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "ori a3, a1, 1365", nop, nop
  check_eq a3, 0x00000555
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x00000000)"
  pkt "ori a3, a1, -1366", nop, nop, nop
  check_eq a3, 0xfffffaaa

# andi
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x00000000)"
  pkt "andi a3, a1, 0", nop, nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "andi a3, a1, 1", nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0xffffffe1)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffe1)", "addi a2, a2, %lo(0x00000000)"
  pkt "andi a3, a1, -1", nop, nop, nop
  check_eq a3, 0xffffffe1
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "andi a3, a1, 2047", nop, nop
  check_eq a3, 0x000007ff
  pkt "lui a1, %hi(0x00000020)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000020)", "addi a2, a2, %lo(0x00000000)"
  pkt "andi a3, a1, -2048", nop, nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "andi a3, a1, 1365", nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x00000000)"
  pkt "andi a3, a1, -1366", nop, nop, nop
  check_eq a3, 0x00008000

# slli
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt "slli a4, a1, 0", nop, nop, nop
  check_eq a4, 0x12345678
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "slli a4, a1, 1", nop, nop
  check_eq a4, 0xfffffffe
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt "slli a4, a1, 15", nop, nop, nop
  check_eq a4, 0x2b3c0000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "slli a4, a1, 16", nop, nop
  check_eq a4, 0xffff0000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "slli a4, a1, 31", nop, nop, nop
  check_eq a4, 0x00000000

# srli
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "srli a4, a1, 0", nop, nop, nop
  check_eq a4, 0x80000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srli a4, a1, 1", nop, nop
  check_eq a4, 0x3fffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "srli a4, a1, 15", nop, nop, nop
  check_eq a4, 0x00010000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srli a4, a1, 16", nop, nop
  check_eq a4, 0x00007fff
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "srli a4, a1, 31", nop, nop, nop
  check_eq a4, 0x00000000

# srai
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "srai a4, a1, 0", nop, nop, nop
  check_eq a4, 0x7fffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srai a4, a1, 1", nop, nop
  check_eq a4, 0xc0000000
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x00000000)"
  pkt "srai a4, a1, 15", nop, nop, nop
  check_eq a4, 0xffffbd5b
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srai a4, a1, 16", nop, nop
  check_eq a4, 0x00001234
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt "srai a4, a1, 31", nop, nop, nop
  check_eq a4, 0x00000000

# lui
  pkt "lui s2, 0x0", nop, nop, nop
  check_eq s2, 0x00000000
  pkt nop, "lui s2, 0x1", nop, nop
  check_eq s2, 0x00001000
  pkt "lui s2, 0x80000", nop, nop, nop
  check_eq s2, 0x80000000
  pkt nop, "lui s2, 0xfffff", nop, nop
  check_eq s2, 0xfffff000
  pkt "lui s2, 0x12345", nop, nop, nop
  check_eq s2, 0x12345000

# auipc uses the address of its own position
.Lauipc0:
  pkt "auipc s3, 0x0", nop, nop, nop
  check_eq s3, (.Lauipc0 + 0 + 0x00000000)
.Lauipc1:
  pkt nop, "auipc s3, 0x1", nop, nop
  check_eq s3, (.Lauipc1 + 4 + 0x00001000)
.Lauipc2:
  pkt "auipc s3, 0xfffff", nop, nop, nop
  check_eq s3, (.Lauipc2 + 0 + 0xfffff000)
.Lauipc3:
  pkt nop, "auipc s3, 0x80000", nop, nop
  check_eq s3, (.Lauipc3 + 4 + 0x80000000)

# writes to x0 are dropped
  pkt "lui a1, %hi(0x00001234)", "lui a2, %hi(0x00005678)"
  pkt "addi a1, a1, %lo(0x00001234)", "addi a2, a2, %lo(0x00005678)"
  pkt "add x0, a1, a2", "addi x0, x0, 5"
  pkt "lui x0, 0x12345", "or a0, x0, x0"
  check_eq a0, 0x00000000
  check_eq x0, 0x00000000

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end
