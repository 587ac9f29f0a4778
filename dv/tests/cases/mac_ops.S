.include "dkd_test.inc"

  test_begin

  .text
test_main:

# dmac
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x80008000)", "lui a2, %hi(0x80008000)"
  pkt "addi a1, a1, %lo(0x80008000)", "addi a2, a2, %lo(0x80008000)"
  pkt nop, nop, "dmac acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x00000000
  check_eq a6, 0x00000001
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0x7fff7fff)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0x7fff7fff)"
  pkt nop, nop, "dmac acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0xfffe0002
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x00000001)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000001)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "dmac acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x00000003
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, nop, "dmac acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x8000ffff
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x00010002)", "lui a2, %hi(0x00030004)"
  pkt "addi a1, a1, %lo(0x00010002)", "addi a2, a2, %lo(0x00030004)"
  pkt nop, nop, "dmac acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x0000000b
  check_eq a6, 0xffffff80
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x86f0ce2e)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x86f0ce2e)"
  pkt nop, nop, "dmac acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x1c6bf121
  check_eq a6, 0x00000001
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0x4567ceb1)", "lui a2, %hi(0x4a800646)"
  pkt "addi a1, a1, %lo(0x4567ceb1)", "addi a2, a2, %lo(0x4a800646)"
  pkt nop, nop, "dmac acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x12fd23e5
  check_eq a6, 0x00000001
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0xa8902e32)", "lui a2, %hi(0xffff8000)"
  pkt "addi a1, a1, %lo(0xa8902e32)", "addi a2, a2, %lo(0xffff8000)"
  pkt nop, nop, "dmac acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0xe8e7576f
  check_eq a6, 0xffffffff

# dmacsub
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x80008000)", "lui a2, %hi(0x80008000)"
  pkt "addi a1, a1, %lo(0x80008000)", "addi a2, a2, %lo(0x80008000)"
  pkt nop, nop, "dmacsub acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x80000000
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x00000001)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000001)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0x7fff7fff)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0x7fff7fff)"
  pkt nop, nop, "dmacsub acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x8001ffff
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "dmacsub acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0xfffffffd
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, nop, "dmacsub acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x7fff0000
  check_eq a6, 0xffffff80
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x00010002)", "lui a2, %hi(0x00030004)"
  pkt "addi a1, a1, %lo(0x00010002)", "addi a2, a2, %lo(0x00030004)"
  pkt nop, nop, "dmacsub acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x7ffffff5
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "dmacsub acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x800068ac
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "dmacsub acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x3456e146
  check_eq a6, 0x00000012
  pkt "lui a3, %hi(0x00000001)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000001)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x00007fff)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x00007fff)"
  pkt nop, nop, "dmacsub acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0xffff8002
  check_eq a6, 0xffffffff

# dmacu
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x80008000)", "lui a2, %hi(0x80008000)"
  pkt "addi a1, a1, %lo(0x80008000)", "addi a2, a2, %lo(0x80008000)"
  pkt nop, nop, "dmacu acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x80000000
  check_eq a6, 0xffffff80
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0x7fff7fff)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0x7fff7fff)"
  pkt nop, nop, "dmacu acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x7ffe0001
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "dmacu acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x3452789c
  check_eq a6, 0x00000014
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, nop, "dmacu acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x7fff0000
  check_eq a6, 0xffffff80
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x00010002)", "lui a2, %hi(0x00030004)"
  pkt "addi a1, a1, %lo(0x00010002)", "addi a2, a2, %lo(0x00030004)"
  pkt nop, nop, "dmacu acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x345678a5
  check_eq a6, 0x00000012
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0xafd798c2)", "lui a2, %hi(0x942af46d)"
  pkt "addi a1, a1, %lo(0xafd798c2)", "addi a2, a2, %lo(0x942af46d)"
  pkt nop, nop, "dmacu acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0xf79f17df
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0x12345678)", "lui a2, %hi(0x00000020)"
  pkt "addi a1, a1, %lo(0x12345678)", "addi a2, a2, %lo(0x00000020)"
  pkt nop, nop, "dmacu acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x000aceff
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x00000001)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000001)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x00000020)", "lui a2, %hi(0x12345678)"
  pkt "addi a1, a1, %lo(0x00000020)", "addi a2, a2, %lo(0x12345678)"
  pkt nop, nop, "dmacu acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x000acf01
  check_eq a6, 0x00000000

# dmacsubu
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x0000007f)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x0000007f)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x80008000)", "lui a2, %hi(0x80008000)"
  pkt "addi a1, a1, %lo(0x80008000)", "addi a2, a2, %lo(0x80008000)"
  pkt nop, nop, "dmacsubu acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x7fffffff
  check_eq a6, 0x0000007f
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0x7fff7fff)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0x7fff7fff)"
  pkt nop, nop, "dmacsubu acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x0001fffe
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "dmacsubu acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x345a7898
  check_eq a6, 0x00000010
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, nop, "dmacsubu acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x8000ffff
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x00010002)", "lui a2, %hi(0x00030004)"
  pkt "addi a1, a1, %lo(0x00010002)", "addi a2, a2, %lo(0x00030004)"
  pkt nop, nop, "dmacsubu acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x3456788f
  check_eq a6, 0x00000012
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x00000001)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x00000001)"
  pkt nop, nop, "dmacsubu acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x34567899
  check_eq a6, 0x00000012
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x12345678)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x12345678)"
  pkt nop, nop, "dmacsubu acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x2facd0d4
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x12345678)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x12345678)"
  pkt nop, nop, "dmacsubu acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x7fffa988
  check_eq a6, 0x00000000

# dmul
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x80008000)", "lui a2, %hi(0x80008000)"
  pkt "addi a1, a1, %lo(0x80008000)", "addi a2, a2, %lo(0x80008000)"
  pkt nop, nop, "dmul acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x80000000
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0x7fff7fff)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0x7fff7fff)"
  pkt nop, nop, "dmul acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x7ffe0002
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "dmul acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x00000002
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, nop, "dmul acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x80010000
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x00010002)", "lui a2, %hi(0x00030004)"
  pkt "addi a1, a1, %lo(0x00010002)", "addi a2, a2, %lo(0x00030004)"
  pkt nop, nop, "dmul acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x0000000b
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x00000001)", "lui a2, %hi(0x00008000)"
  pkt "addi a1, a1, %lo(0x00000001)", "addi a2, a2, %lo(0x00008000)"
  pkt nop, nop, "dmul acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0xffff8000
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0x00000020)", "lui a2, %hi(0xffff8000)"
  pkt "addi a1, a1, %lo(0x00000020)", "addi a2, a2, %lo(0xffff8000)"
  pkt nop, nop, "dmul acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0xfff00000
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0x80000000)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0x80000000)"
  pkt nop, nop, "dmul acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x00008000
  check_eq a6, 0x00000000

# dmulsub
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x80008000)", "lui a2, %hi(0x80008000)"
  pkt "addi a1, a1, %lo(0x80008000)", "addi a2, a2, %lo(0x80008000)"
  pkt nop, nop, "dmulsub acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x80000000
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0x7fff7fff)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0x7fff7fff)"
  pkt nop, nop, "dmulsub acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x8001fffe
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "dmulsub acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0xfffffffe
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, nop, "dmulsub acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x7fff0000
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x00000001)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000001)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x00010002)", "lui a2, %hi(0x00030004)"
  pkt "addi a1, a1, %lo(0x00010002)", "addi a2, a2, %lo(0x00030004)"
  pkt nop, nop, "dmulsub acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0xfffffff5
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "dmulsub acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x00000000
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x0000007f)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x0000007f)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0xffff8000)", "lui a2, %hi(0x186984a4)"
  pkt "addi a1, a1, %lo(0xffff8000)", "addi a2, a2, %lo(0x186984a4)"
  pkt nop, nop, "dmulsub acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0xc2521869
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x00000000)", "lui a2, %hi(0x00000000)"
  pkt "addi a1, a1, %lo(0x00000000)", "addi a2, a2, %lo(0x00000000)"
  pkt nop, nop, "dmulsub acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x00000000
  check_eq a6, 0x00000000

# dmulu
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x80008000)", "lui a2, %hi(0x80008000)"
  pkt "addi a1, a1, %lo(0x80008000)", "addi a2, a2, %lo(0x80008000)"
  pkt nop, nop, "dmulu acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x80000000
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x0000007f)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x0000007f)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0x7fff7fff)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0x7fff7fff)"
  pkt nop, nop, "dmulu acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x7ffe0002
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "dmulu acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0xfffc0002
  check_eq a6, 0x00000001
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, nop, "dmulu acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x7fff0000
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x00010002)", "lui a2, %hi(0x00030004)"
  pkt "addi a1, a1, %lo(0x00010002)", "addi a2, a2, %lo(0x00030004)"
  pkt nop, nop, "dmulu acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x0000000b
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x80000000)", "lui a2, %hi(0x43b94ff3)"
  pkt "addi a1, a1, %lo(0x80000000)", "addi a2, a2, %lo(0x43b94ff3)"
  pkt nop, nop, "dmulu acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x21dc8000
  check_eq a6, 0x00000000
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0x7fffffff)", "lui a2, %hi(0xffffffe1)"
  pkt "addi a1, a1, %lo(0x7fffffff)", "addi a2, a2, %lo(0xffffffe1)"
  pkt nop, nop, "dmulu acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x7fde8020
  check_eq a6, 0x00000001
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0xdeadbeef)", "lui a2, %hi(0x5e657926)"
  pkt "addi a1, a1, %lo(0xdeadbeef)", "addi a2, a2, %lo(0x5e657926)"
  pkt nop, nop, "dmulu acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0xac76aebb
  check_eq a6, 0x00000000

# dmulsubu
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x80008000)", "lui a2, %hi(0x80008000)"
  pkt "addi a1, a1, %lo(0x80008000)", "addi a2, a2, %lo(0x80008000)"
  pkt nop, nop, "dmulsubu acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0x80000000
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x00000001)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000001)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0x7fff7fff)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0x7fff7fff)"
  pkt nop, nop, "dmulsubu acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0x8001fffe
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x0000007f)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x0000007f)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0xffffffff)", "lui a2, %hi(0xffffffff)"
  pkt "addi a1, a1, %lo(0xffffffff)", "addi a2, a2, %lo(0xffffffff)"
  pkt nop, nop, "dmulsubu acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x0003fffe
  check_eq a6, 0xfffffffe
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x80007fff)", "lui a2, %hi(0x7fff8000)"
  pkt "addi a1, a1, %lo(0x80007fff)", "addi a2, a2, %lo(0x7fff8000)"
  pkt nop, nop, "dmulsubu acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0x80010000
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a1, %hi(0x00010002)", "lui a2, %hi(0x00030004)"
  pkt "addi a1, a1, %lo(0x00010002)", "addi a2, a2, %lo(0x00030004)"
  pkt nop, nop, "dmulsubu acc0, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accrh a6, acc0", nop
  check_eq a5, 0xfffffff5
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x0000007f)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x0000007f)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x0000001f)", "lui a2, %hi(0x7ceb1b7b)"
  pkt "addi a1, a1, %lo(0x0000001f)", "addi a2, a2, %lo(0x7ceb1b7b)"
  pkt nop, nop, "dmulsubu acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc1", nop
  pkt nop, nop, "accrh a6, acc1", nop
  check_eq a5, 0xfffcac1b
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt "lui a1, %hi(0x9cdc215d)", "lui a2, %hi(0x12345678)"
  pkt "addi a1, a1, %lo(0x9cdc215d)", "addi a2, a2, %lo(0x12345678)"
  pkt nop, nop, "dmulsubu acc2, a1, a2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0xe993c9b8
  check_eq a6, 0xffffffff
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt "lui a1, %hi(0x780b6075)", "lui a2, %hi(0x16f134f9)"
  pkt "addi a1, a1, %lo(0x780b6075)", "addi a2, a2, %lo(0x16f134f9)"
  pkt nop, nop, "dmulsubu acc3, a1, a2", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0xe14875d8
  check_eq a6, 0xffffffff

# accw sign extends, accwh keeps the low word
  pkt "lui a1, %hi(0x80000001)", "lui a2, %hi(0x0000017f)"
  pkt "addi a1, a1, %lo(0x80000001)", "addi a2, a2, %lo(0x0000017f)"
  pkt nop, nop, "accw acc2, a1", nop
  pkt nop, nop, "accrh a5, acc2", nop
  check_eq a5, 0xffffffff
  pkt nop, nop, "accwh acc2, a2", nop
  pkt nop, nop, "accrh a5, acc2", nop
  pkt nop, nop, "accr a6, acc2", nop
  check_eq a5, 0x0000007f
  check_eq a6, 0x80000001

# accclr
  pkt nop, nop, "accclr acc2", nop
  pkt nop, nop, "accr a5, acc2", nop
  pkt nop, nop, "accrh a6, acc2", nop
  check_eq a5, 0x00000000
  check_eq a6, 0x00000000

# accext with rounding and saturation
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x0000007f)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x0000007f)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt nop, nop, "accext a5, acc0, 0", nop
  check_eq a5, 0x7fffffff
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt nop, nop, "accext a5, acc1, 0", nop
  check_eq a5, 0x80000000
  pkt "lui a3, %hi(0x7fffffff)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x7fffffff)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt nop, nop, "accext a5, acc2, 0", nop
  check_eq a5, 0x7fffffff
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt nop, nop, "accext a5, acc3, 0", nop
  check_eq a5, 0x7fffffff
  pkt "lui a3, %hi(0x80000000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x80000000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt nop, nop, "accext a5, acc0, 1", nop
  check_eq a5, 0x40000000
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt nop, nop, "accext a5, acc1, 1", nop
  check_eq a5, 0x00000000
  pkt "lui a3, %hi(0x00000003)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00000003)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt nop, nop, "accext a5, acc2, 1", nop
  check_eq a5, 0x00000002
  pkt "lui a3, %hi(0xfffffffd)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xfffffffd)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt nop, nop, "accext a5, acc3, 1", nop
  check_eq a5, 0xffffffff
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt nop, nop, "accext a5, acc0, 8", nop
  check_eq a5, 0x12345679
  pkt "lui a3, %hi(0x3456789a)", "lui a4, %hi(0x00000012)"
  pkt "addi a3, a3, %lo(0x3456789a)", "addi a4, a4, %lo(0x00000012)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt nop, nop, "accext a5, acc1, 31", nop
  check_eq a5, 0x00000024
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000080)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000080)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt nop, nop, "accext a5, acc2, 31", nop
  check_eq a5, 0xffffff00
  pkt "lui a3, %hi(0x00007fff)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00007fff)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt nop, nop, "accexth a5, acc3, 0", nop
  check_eq a5, 0x00007fff
  pkt "lui a3, %hi(0x00008000)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x00008000)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt nop, nop, "accexth a5, acc0, 0", nop
  check_eq a5, 0x00007fff
  pkt "lui a3, %hi(0xffff8000)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffff8000)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt nop, nop, "accexth a5, acc1, 0", nop
  check_eq a5, 0xffff8000
  pkt "lui a3, %hi(0xffff7fff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffff7fff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt nop, nop, "accexth a5, acc2, 0", nop
  check_eq a5, 0xffff8000
  pkt "lui a3, %hi(0x0fffffff)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x0fffffff)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt nop, nop, "accexth a5, acc3, 15", nop
  check_eq a5, 0x00002000
  pkt "lui a3, %hi(0x007fff80)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x007fff80)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt nop, nop, "accexth a5, acc0, 8", nop
  check_eq a5, 0x00007fff
  pkt "lui a3, %hi(0x007fff7f)", "lui a4, %hi(0x00000000)"
  pkt "addi a3, a3, %lo(0x007fff7f)", "addi a4, a4, %lo(0x00000000)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt nop, nop, "accexth a5, acc1, 8", nop
  check_eq a5, 0x00007fff
  pkt "lui a3, %hi(0xffffffff)", "lui a4, %hi(0x000000ff)"
  pkt "addi a3, a3, %lo(0xffffffff)", "addi a4, a4, %lo(0x000000ff)"
  pkt nop, nop, "accw acc2, a3", nop
  pkt nop, nop, "accwh acc2, a4", nop
  pkt nop, nop, "accexth a5, acc2, 31", nop
  check_eq a5, 0x00000000
  pkt "lui a3, %hi(0x00000000)", "lui a4, %hi(0x00000040)"
  pkt "addi a3, a3, %lo(0x00000000)", "addi a4, a4, %lo(0x00000040)"
  pkt nop, nop, "accw acc3, a3", nop
  pkt nop, nop, "accwh acc3, a4", nop
  pkt nop, nop, "accext a5, acc3, 16", nop
  check_eq a5, 0x00400000

# back-to-back accumulation into one accumulator
  pkt nop, nop, "accclr acc3", nop
  pkt "lui a1, %hi(0x7fff7fff)", "lui a2, %hi(0x7fff7fff)"
  pkt "addi a1, a1, %lo(0x7fff7fff)", "addi a2, a2, %lo(0x7fff7fff)"
  pkt "lui s2, %hi(0x80008000)", "lui s3, %hi(0x7fff7fff)"
  pkt "addi s2, s2, %lo(0x80008000)", "addi s3, s3, %lo(0x7fff7fff)"
  pkt "lui s4, %hi(0x12345678)", "lui s5, %hi(0x9abcdef0)"
  pkt "addi s4, s4, %lo(0x12345678)", "addi s5, s5, %lo(0x9abcdef0)"
  pkt "lui s6, %hi(0xffff0001)", "lui s7, %hi(0x0002ffff)"
  pkt "addi s6, s6, %lo(0xffff0001)", "addi s7, s7, %lo(0x0002ffff)"
  pkt nop, nop, "dmac acc3, a1, a2", nop
  pkt nop, nop, "dmac acc3, s2, s3", nop
  pkt nop, nop, "dmac acc3, s4, s5", nop
  pkt nop, nop, "dmac acc3, s6, s7", nop
  pkt nop, nop, "dmac acc3, a1, a2", nop
  pkt nop, nop, "dmac acc3, s2, s3", nop
  pkt nop, nop, "dmac acc3, s4, s5", nop
  pkt nop, nop, "dmac acc3, s6, s7", nop
  pkt nop, nop, "dmac acc3, a1, a2", nop
  pkt nop, nop, "dmac acc3, s2, s3", nop
  pkt nop, nop, "dmac acc3, s4, s5", nop
  pkt nop, nop, "dmac acc3, s6, s7", nop
  pkt nop, nop, "accr a5, acc3", nop
  pkt nop, nop, "accrh a6, acc3", nop
  check_eq a5, 0xc8e2540d
  check_eq a6, 0xffffffff

# accumulators are private to their index
  pkt "lui a3, %hi(0x02030405)", "lui a4, %hi(0x00000001)"
  pkt "addi a3, a3, %lo(0x02030405)", "addi a4, a4, %lo(0x00000001)"
  pkt nop, nop, "accw acc0, a3", nop
  pkt nop, nop, "accwh acc0, a4", nop
  pkt "lui a3, %hi(0x0b0c0d0e)", "lui a4, %hi(0x0000000a)"
  pkt "addi a3, a3, %lo(0x0b0c0d0e)", "addi a4, a4, %lo(0x0000000a)"
  pkt nop, nop, "accw acc1, a3", nop
  pkt nop, nop, "accwh acc1, a4", nop
  pkt "lui a1, %hi(0x00020003)", "lui a2, %hi(0x00040005)"
  pkt "addi a1, a1, %lo(0x00020003)", "addi a2, a2, %lo(0x00040005)"
  pkt nop, nop, "dmac acc0, a1, a2", nop
  pkt nop, nop, "dmacsub acc1, a1, a2", nop
  pkt nop, nop, "accr a5, acc0", nop
  pkt nop, nop, "accr a6, acc1", nop
  check_eq a5, 0x0203041c
  check_eq a6, 0x0b0c0cf7

# mac result to a register used at distances 1 to 3
  pkt "lui a1, %hi(0x00000123)", "lui a2, %hi(0x00000456)"
  pkt "addi a1, a1, %lo(0x00000123)", "addi a2, a2, %lo(0x00000456)"
  pkt nop, nop, "mul a3, a1, a2", nop
  pkt "addi a4, a3, 1", nop, nop, nop
  check_eq a4, 0x0004edc3
  pkt nop, nop, "mul a3, a1, a1", nop
  pkt nop, "addi s9, x0, 0", nop, nop
  pkt nop, "addi a4, a3, 2", nop, nop
  check_eq a4, 0x00014acb
  pkt nop, nop, "mulh a3, a2, a2", nop
  pkt nop, "addi s9, x0, 0", nop, nop
  pkt nop, "addi s9, x0, 0", nop, nop
  pkt "add a4, a3, a1", nop, nop, nop
  check_eq a4, 0x00000123
  pkt nop, nop, "accr a3, acc0", nop
  pkt "addi a4, a3, 0", nop, nop, nop
  check_eq a4, 0x0203041c

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end
