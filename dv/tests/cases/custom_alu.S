.include "dkd_test.inc"

  test_begin

  .text
test_main:

# sadd
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "sadd a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "sadd a0, a1, a2", nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x7fffffff)"
  pkt "sadd a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, "sadd a0, a1, a2", nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x00000005)", "lui a2, %hi(0xfffffffd)"
  pkt "addi a1, a1, %lo(0x00000005)", "addi a2, a2, %lo(0xfffffffd)"
  pkt "sadd a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000002
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00007fff)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00007fff)"
  pkt nop, "sadd a0, a1, a2", nop, nop
  check_eq a0, 0x1234d677
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x7b87a9e2)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x7b87a9e2)"
  pkt "sadd a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7b87a9e2
  pkt "lui a1, %hi(0x0000001f)", "lui a2, %hi(0x00000020)"
  pkt "addi a1, a1, %lo(0x0000001f)", "addi a2, a2, %lo(0x00000020)"
  pkt nop, "sadd a0, a1, a2", nop, nop
  check_eq a0, 0x0000003f
  pkt "lui a1, %hi(0x7fff8000)", "lui a2, %hi(0x80007fff)"
  pkt "addi a1, a1, %lo(0x7fff8000)", "addi a2, a2, %lo(0x80007fff)"
  pkt "sadd a0, a1, a2", nop, nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x00007fff)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x00007fff)"
  pkt nop, "sadd a0, a1, a2", nop, nop
  check_eq a0, 0xffffffff

# ssub
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000001)"
  pkt "ssub a0, a1, a2", nop, nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "ssub a0, a1, a2", nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x80000000)"
  pkt "ssub a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, "ssub a0, a1, a2", nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x0000000a)", "lui a2, %hi(0x00000003)"
  pkt "addi a1, a1, %lo(0x0000000a)", "addi a2, a2, %lo(0x00000003)"
  pkt "ssub a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000007
  pkt "lui a1, %hi(0x0f0f1c69)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x0f0f1c69)", "addi a2, a2, %lo(0x7fffffff)"
  pkt nop, "ssub a0, a1, a2", nop, nop
  check_eq a0, 0x8f0f1c6a
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0xae729aff)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0xae729aff)"
  pkt "ssub a0, a1, a2", nop, nop, nop
  check_eq a0, 0x63c1bb79
  pkt "lui a1, %hi(0x00000020)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0x00000020)", "addi a2, a2, %lo(0xffffffe1)"
  pkt nop, "ssub a0, a1, a2", nop, nop
  check_eq a0, 0x0000003f
  pkt "lui a1, %hi(0xffffffe1)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0xffffffe1)", "addi a2, a2, %lo(0x7fffffff)"
  pkt "ssub a0, a1, a2", nop, nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x1cce9c77)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x1cce9c77)"
  pkt nop, "ssub a0, a1, a2", nop, nop
  check_eq a0, 0xe331e389

# saddh
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0x00010001)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0x00010001)"
  pkt "saddh a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7fff7fff
  pkt "lui a1, %hi(0x80008000)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x80008000)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "saddh a0, a1, a2", nop, nop
  check_eq a0, 0x80008000
  pkt "lui a1, %hi(0x7fff8000)", "lui a2, %hi(0x8000ffff)"
  pkt "addi a1, a1, %lo(0x7fff8000)", "addi a2, a2, %lo(0x8000ffff)"
  pkt "saddh a0, a1, a2", nop, nop, nop
  check_eq a0, 0xffff8000
  pkt "lui a1, %hi(0x12340001)", "lui a2, %hi(0x0001ffff)"
  pkt "addi a1, a1, %lo(0x12340001)", "addi a2, a2, %lo(0x0001ffff)"
  pkt nop, "saddh a0, a1, a2", nop, nop
  check_eq a0, 0x12350000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffe1)"
  pkt "saddh a0, a1, a2", nop, nop, nop
  check_eq a0, 0xfffeffe0
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xe2b50ae1)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xe2b50ae1)"
  pkt nop, "saddh a0, a1, a2", nop, nop
  check_eq a0, 0xe2b40ae0
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "saddh a0, a1, a2", nop, nop, nop
  check_eq a0, 0xffff0000
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0xffff8000)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0xffff8000)"
  pkt nop, "saddh a0, a1, a2", nop, nop
  check_eq a0, 0xffff8000
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x12345678)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x12345678)"
  pkt "saddh a0, a1, a2", nop, nop, nop
  check_eq a0, 0x1234d678

# ssubh
  pkt "lui a1, %hi(0x80008000)", "lui a2, %hi(0x00010001)"
  pkt "addi a1, a1, %lo(0x80008000)", "addi a2, a2, %lo(0x00010001)"
  pkt "ssubh a0, a1, a2", nop, nop, nop
  check_eq a0, 0x80008000
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, "ssubh a0, a1, a2", nop, nop
  check_eq a0, 0x7fff7fff
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x80008000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x80008000)"
  pkt "ssubh a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7fff7fff
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x11111111)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x11111111)"
  pkt nop, "ssubh a0, a1, a2", nop, nop
  check_eq a0, 0x01234567
  pkt "lui a1, %hi(0xf7ab62a8)", "lui a2, %hi(0x0000001f)"
  pkt "addi a1, a1, %lo(0xf7ab62a8)", "addi a2, a2, %lo(0x0000001f)"
  pkt "ssubh a0, a1, a2", nop, nop, nop
  check_eq a0, 0xf7ab6289
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0xddbad0b1)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0xddbad0b1)"
  pkt nop, "ssubh a0, a1, a2", nop, nop
  check_eq a0, 0x22467fff
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x80000000)"
  pkt "ssubh a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7fff5678
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0x80007fff)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0x80007fff)"
  pkt nop, "ssubh a0, a1, a2", nop, nop
  check_eq a0, 0x7fff0000
  pkt "lui a1, %hi(0x8000cb60)", "lui a2, %hi(0x00008000)"
  pkt "addi a1, a1, %lo(0x8000cb60)", "addi a2, a2, %lo(0x00008000)"
  pkt "ssubh a0, a1, a2", nop, nop, nop
  check_eq a0, 0x80004b60

# srar
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "srar a0, a1, a2", nop, nop, nop
  check_eq a0, 0x40000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt nop, "srar a0, a1, a2", nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x00000003)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x00000003)", "addi a2, a2, %lo(0x00000001)"
  pkt "srar a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000002
  pkt "lui a1, %hi(0xfffffffd)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0xfffffffd)", "addi a2, a2, %lo(0x00000001)"
  pkt nop, "srar a0, a1, a2", nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x0000001f)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x0000001f)"
  pkt "srar a0, a1, a2", nop, nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x0000001f)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x0000001f)"
  pkt nop, "srar a0, a1, a2", nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt "srar a0, a1, a2", nop, nop, nop
  check_eq a0, 0x12345678
  pkt "lui a1, %hi(0x00000005)", "lui a2, %hi(0x00000021)"
  pkt "addi a1, a1, %lo(0x00000005)", "addi a2, a2, %lo(0x00000021)"
  pkt nop, "srar a0, a1, a2", nop, nop
  check_eq a0, 0x00000003
  pkt "lui a1, %hi(0xfffffffb)", "lui a2, %hi(0x00000002)"
  pkt "addi a1, a1, %lo(0xfffffffb)", "addi a2, a2, %lo(0x00000002)"
  pkt "srar a0, a1, a2", nop, nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x6e1e98e2)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x6e1e98e2)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srar a0, a1, a2", nop, nop
  check_eq a0, 0x6e1e98e2
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x7fffffff)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x7fffffff)"
  pkt "srar a0, a1, a2", nop, nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x1a44db6e)", "lui a2, %hi(0x387be8b8)"
  pkt "addi a1, a1, %lo(0x1a44db6e)", "addi a2, a2, %lo(0x387be8b8)"
  pkt nop, "srar a0, a1, a2", nop, nop
  check_eq a0, 0x0000001a
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x00008000)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x00008000)"
  pkt "srar a0, a1, a2", nop, nop, nop
  check_eq a0, 0xdeadbeef
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0xdeadbeef)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0xdeadbeef)"
  pkt nop, "srar a0, a1, a2", nop, nop
  check_eq a0, 0x00000001

# slls
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x0000001e)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x0000001e)"
  pkt "slls a0, a1, a2", nop, nop, nop
  check_eq a0, 0x40000000
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x0000001f)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x0000001f)"
  pkt nop, "slls a0, a1, a2", nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x0000001f)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x0000001f)"
  pkt "slls a0, a1, a2", nop, nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0xc0000000)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0xc0000000)", "addi a2, a2, %lo(0x00000001)"
  pkt nop, "slls a0, a1, a2", nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0xbfffffff)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0xbfffffff)", "addi a2, a2, %lo(0x00000001)"
  pkt "slls a0, a1, a2", nop, nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0x40000000)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x40000000)", "addi a2, a2, %lo(0x00000001)"
  pkt nop, "slls a0, a1, a2", nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt "slls a0, a1, a2", nop, nop, nop
  check_eq a0, 0x12345678
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000023)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000023)"
  pkt nop, "slls a0, a1, a2", nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0x00000003)", "lui a2, %hi(0x0000001e)"
  pkt "addi a1, a1, %lo(0x00000003)", "addi a2, a2, %lo(0x0000001e)"
  pkt "slls a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x00007fff)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x00007fff)"
  pkt nop, "slls a0, a1, a2", nop, nop
  check_eq a0, 0x80000000
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x00000020)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x00000020)"
  pkt "slls a0, a1, a2", nop, nop, nop
  check_eq a0, 0xffff8000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, "slls a0, a1, a2", nop, nop
  check_eq a0, 0xffffffff
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x384a54c5)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x384a54c5)"
  pkt "slls a0, a1, a2", nop, nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0x01b56748)", "lui a2, %hi(0xea5b1e10)"
  pkt "addi a1, a1, %lo(0x01b56748)", "addi a2, a2, %lo(0xea5b1e10)"
  pkt nop, "slls a0, a1, a2", nop, nop
  check_eq a0, 0x7fffffff

# sat16
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0x00000000)"
  pkt "sat16 a0, a1", nop, nop, nop
  check_eq a0, 0x00007fff
  pkt "lui a1, %hi(0x00008000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00008000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sat16 a0, a1", nop, nop
  check_eq a0, 0x00007fff
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x00000000)"
  pkt "sat16 a0, a1", nop, nop, nop
  check_eq a0, 0xffff8000
  pkt "lui a1, %hi(0xffff7fff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffff7fff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sat16 a0, a1", nop, nop
  check_eq a0, 0xffff8000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "sat16 a0, a1", nop, nop, nop
  check_eq a0, 0xffff8000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sat16 a0, a1", nop, nop
  check_eq a0, 0x00007fff
  pkt "lui a1, %hi(0x00001234)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00001234)", "addi a2, a2, %lo(0x00000000)"
  pkt "sat16 a0, a1", nop, nop, nop
  check_eq a0, 0x00001234
  pkt "lui a1, %hi(0x577f8847)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x577f8847)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sat16 a0, a1", nop, nop
  check_eq a0, 0x00007fff
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "sat16 a0, a1", nop, nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0xff9d608a)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xff9d608a)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sat16 a0, a1", nop, nop
  check_eq a0, 0xffff8000
  pkt "lui a1, %hi(0x00007fff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00007fff)", "addi a2, a2, %lo(0x00000000)"
  pkt "sat16 a0, a1", nop, nop, nop
  check_eq a0, 0x00007fff
  pkt "lui a1, %hi(0xa3b0718f)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xa3b0718f)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sat16 a0, a1", nop, nop
  check_eq a0, 0xffff8000

# abss
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "abss a0, a1", nop, nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0x80000001)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000001)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "abss a0, a1", nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "abss a0, a1", nop, nop, nop
  check_eq a0, 0x00000001
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "abss a0, a1", nop, nop
  check_eq a0, 0x00000000
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "abss a0, a1", nop, nop, nop
  check_eq a0, 0x7fffffff
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "abss a0, a1", nop, nop
  check_eq a0, 0x21524111
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x00000000)"
  pkt "abss a0, a1", nop, nop, nop
  check_eq a0, 0x00008000
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "abss a0, a1", nop, nop
  check_eq a0, 0x00008000
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x00000000)"
  pkt "abss a0, a1", nop, nop, nop
  check_eq a0, 0x7fff8001
  pkt "lui a1, %hi(0x00000020)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000020)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "abss a0, a1", nop, nop
  check_eq a0, 0x00000020
  pkt "lui a1, %hi(0x0000001f)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x0000001f)", "addi a2, a2, %lo(0x00000000)"
  pkt "abss a0, a1", nop, nop, nop
  check_eq a0, 0x0000001f

# srari
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "srari a3, a1, 1", nop, nop, nop
  check_eq a3, 0x40000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srari a3, a1, 1", nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "srari a3, a1, 31", nop, nop, nop
  check_eq a3, 0xffffffff
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srari a3, a1, 31", nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "srari a3, a1, 31", nop, nop, nop
  check_eq a3, 0x00000000
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srari a3, a1, 0", nop, nop
  check_eq a3, 0x12345678
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x00000000)"
  pkt "srari a3, a1, 4", nop, nop, nop
  check_eq a3, 0xfdeadbef
  pkt "lui a1, %hi(0x0000ffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x0000ffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srari a3, a1, 16", nop, nop
  check_eq a3, 0x00000001
  pkt "lui a1, %hi(0xffff0000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffff0000)", "addi a2, a2, %lo(0x00000000)"
  pkt "srari a3, a1, 15", nop, nop, nop
  check_eq a3, 0xfffffffe
  pkt "lui a1, %hi(0x00000006)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000006)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "srari a3, a1, 2", nop, nop
  check_eq a3, 0x00000002

# sllsi
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "sllsi a3, a1, 1", nop, nop, nop
  check_eq a3, 0x7fffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sllsi a3, a1, 1", nop, nop
  check_eq a3, 0xfffffffe
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt "sllsi a3, a1, 31", nop, nop, nop
  check_eq a3, 0x80000000
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sllsi a3, a1, 31", nop, nop
  check_eq a3, 0x7fffffff
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x00000000)"
  pkt "sllsi a3, a1, 31", nop, nop, nop
  check_eq a3, 0x80000000
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sllsi a3, a1, 0", nop, nop
  check_eq a3, 0x12345678
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x00000000)"
  pkt "sllsi a3, a1, 4", nop, nop, nop
  check_eq a3, 0x80000000
  pkt "lui a1, %hi(0x0000ffff)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x0000ffff)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sllsi a3, a1, 16", nop, nop
  check_eq a3, 0x7fffffff
  pkt "lui a1, %hi(0xffff0000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0xffff0000)", "addi a2, a2, %lo(0x00000000)"
  pkt "sllsi a3, a1, 15", nop, nop, nop
  check_eq a3, 0x80000000
  pkt "lui a1, %hi(0x00000006)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000006)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, "sllsi a3, a1, 2", nop, nop
  check_eq a3, 0x00000018

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end
