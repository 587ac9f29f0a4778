.include "dkd_test.inc"

  test_begin

  .text
test_main:

# mul
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x0000000e
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0xfffffff2
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0xfffffff2
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x0000000e
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0xcd502d42)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0xcd502d42)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x023162f0
  pkt "lui a1, %hi(0x2f8b9e9d)", "lui a2, %hi(0x12345678)"
  pkt "addi a1, a1, %lo(0x2f8b9e9d)", "addi a2, a2, %lo(0x12345678)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x729f1798
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0x80000001
  pkt "lui a1, %hi(0x7fff8000)", "lui a2, %hi(0xbea4256e)"
  pkt "addi a1, a1, %lo(0x7fff8000)", "addi a2, a2, %lo(0xbea4256e)"
  pkt nop, nop, "mul a0, a1, a2", nop
  check_eq a0, 0xed490000

# mulh
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x40000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x3fffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x12345678)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x12345678)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x0000091a
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0xd59a0625)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0xd59a0625)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000020)", "lui a2, %hi(0xe36b0753)"
  pkt "addi a1, a1, %lo(0x00000020)", "addi a2, a2, %lo(0xe36b0753)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0xfffffffc
  pkt "lui a1, %hi(0xd38cadcd)", "lui a2, %hi(0x00008000)"
  pkt "addi a1, a1, %lo(0xd38cadcd)", "addi a2, a2, %lo(0x00008000)"
  pkt nop, nop, "mulh a0, a1, a2", nop
  check_eq a0, 0xffffe9c6

# mulhsu
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0xc0000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x3fffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x00000006
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0xfffffff9
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xcb348bfb)", "lui a2, %hi(0x5b1196f7)"
  pkt "addi a1, a1, %lo(0xcb348bfb)", "addi a2, a2, %lo(0x5b1196f7)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0xed380d1d
  pkt "lui a1, %hi(0x7c9df940)", "lui a2, %hi(0x8cb950a5)"
  pkt "addi a1, a1, %lo(0x7c9df940)", "addi a2, a2, %lo(0x8cb950a5)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x448099b9
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0xffffffe1)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x00007fff
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0x00007fff)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0x00007fff)"
  pkt nop, nop, "mulhsu a0, a1, a2", nop
  check_eq a0, 0x00000000

# mulhu
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x40000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x3fffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0xfffffffe
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x00000006
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0xfffffff7
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xcc5aad8f)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0xcc5aad8f)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x662d56c7
  pkt "lui a1, %hi(0x7fff8000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x7fff8000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x7fff7fff
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0xdeadbeee
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "mulhu a0, a1, a2", nop
  check_eq a0, 0x7fffffff

# div
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0x00000003
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0xfffffffd
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0xfffffffd
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0x00000003
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00008000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00008000)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0xffff0000
  pkt "lui a1, %hi(0x93c38b33)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x93c38b33)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xffffffe1)", "lui a2, %hi(0x00007fff)"
  pkt "addi a1, a1, %lo(0xffffffe1)", "addi a2, a2, %lo(0x00007fff)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0xffff8000)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0xffff8000)"
  pkt nop, nop, "div a0, a1, a2", nop
  check_eq a0, 0xffffffff

# divu
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000003
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x7ffffffc
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x00000020)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x00000020)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x06f56df7
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xdeadbeef)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xdeadbeef)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xa3992461)", "lui a2, %hi(0xdeadbeef)"
  pkt "addi a1, a1, %lo(0xa3992461)", "addi a2, a2, %lo(0xdeadbeef)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000020)", "lui a2, %hi(0x0000001f)"
  pkt "addi a1, a1, %lo(0x00000020)", "addi a2, a2, %lo(0x0000001f)"
  pkt nop, nop, "divu a0, a1, a2", nop
  check_eq a0, 0x00000001

# rem
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x12345678
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x33fba0d0)", "lui a2, %hi(0xa16854c6)"
  pkt "addi a1, a1, %lo(0x33fba0d0)", "addi a2, a2, %lo(0xa16854c6)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0x33fba0d0
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0xffffffe1)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0xffffffec
  pkt "lui a1, %hi(0x9a7ef9e4)", "lui a2, %hi(0xffff8000)"
  pkt "addi a1, a1, %lo(0x9a7ef9e4)", "addi a2, a2, %lo(0xffff8000)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0xfffff9e4
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0xdeadbeef)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0xdeadbeef)"
  pkt nop, nop, "rem a0, a1, a2", nop
  check_eq a0, 0xe3f74332

# remu
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x12345678
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0x00000002)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x00000007)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0x00000007)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000007
  pkt "lui a1, %hi(0xfffffff9)", "lui a2, %hi(0xfffffffe)"
  pkt "addi a1, a1, %lo(0xfffffff9)", "addi a2, a2, %lo(0xfffffffe)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0xfffffff9
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0x80007fff)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0x80007fff)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00007fff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x0000001f)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x0000001f)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000002
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x2ad60725)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x2ad60725)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x0000001f)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x0000001f)"
  pkt nop, nop, "remu a0, a1, a2", nop
  check_eq a0, 0x00000016

# divides back to back, each result used at once
  pkt "lui a2, %hi(0x000003e8)", "lui s2, %hi(0x00000007)"
  pkt "addi a2, a2, %lo(0x000003e8)", "addi s2, s2, %lo(0x00000007)"
  pkt nop, nop, "div s4, a2, s2", nop
  pkt "lui a3, %hi(0xfffffc18)", "lui s2, %hi(0x00000007)"
  pkt "addi a3, a3, %lo(0xfffffc18)", "addi s2, s2, %lo(0x00000007)"
  pkt nop, nop, "div s5, a3, s2", nop
  pkt "lui a4, %hi(0x80000000)", "lui s2, %hi(0xffffffff)"
  pkt "addi a4, a4, %lo(0x80000000)", "addi s2, s2, %lo(0xffffffff)"
  pkt nop, nop, "div s6, a4, s2", nop
  pkt "lui a5, %hi(0x075bcd15)", "lui s2, %hi(0x00000000)"
  pkt "addi a5, a5, %lo(0x075bcd15)", "addi s2, s2, %lo(0x00000000)"
  pkt nop, nop, "div s7, a5, s2", nop
  check_eq s4, 0x0000008e
  check_eq s5, 0xffffff72
  check_eq s6, 0x80000000
  check_eq s7, 0xffffffff

# a divide destination overwritten by a younger alu operation
  pkt "lui a1, %hi(0x00000064)", "lui a2, %hi(0x00000003)"
  pkt "addi a1, a1, %lo(0x00000064)", "addi a2, a2, %lo(0x00000003)"
  pkt nop, nop, "divu a3, a1, a2", nop
  pkt "addi a3, x0, 77", nop, nop, nop
  check_eq a3, 0x0000004d

# a divide destination read by the next packet
  pkt "lui a1, %hi(0xffffff9c)", "lui a2, %hi(0x00000007)"
  pkt "addi a1, a1, %lo(0xffffff9c)", "addi a2, a2, %lo(0x00000007)"
  pkt nop, nop, "rem a4, a1, a2", nop
  pkt "addi a5, a4, 1", nop, nop, nop
  check_eq a5, 0xffffffff

# divide and multiply results in consecutive packets
  pkt "lui a1, %hi(0x00012345)", "lui a2, %hi(0x00000011)"
  pkt "addi a1, a1, %lo(0x00012345)", "addi a2, a2, %lo(0x00000011)"
  pkt nop, nop, "divu a3, a1, a2", nop
  pkt nop, nop, "mul a4, a1, a2", nop
  pkt nop, nop, "remu a5, a1, a2", nop
  pkt nop, nop, "mulhu a6, a1, a2", nop
  check_eq a3, 0x00001122
  check_eq a4, 0x00135795
  check_eq a5, 0x00000003
  check_eq a6, 0x00000000

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end
