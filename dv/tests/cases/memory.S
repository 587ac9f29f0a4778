.include "dkd_test.inc"

  test_begin

  .text
test_main:
  li32 s0, DKD_DTCM_BASE + 0x400

# every size and byte offset in every bank
  li32 a1, 0xa0b0c0d0
  pkt nop, nop, nop, "sw a1, 0(s0)"
  li32 a2, 0xb09490b8
  pkt nop, nop, nop, "sb a2, 0(s0)"
  pkt nop, nop, nop, "lb a3, 0(s0)"
  check_eq a3, 0xffffffb8
  pkt nop, nop, nop, "lbu a3, 0(s0)"
  check_eq a3, 0x000000b8
  pkt nop, nop, nop, "lh a3, 0(s0)"
  check_eq a3, 0xffffc0b8
  pkt nop, nop, nop, "lh a3, 2(s0)"
  check_eq a3, 0xffffa0b0
  pkt nop, nop, nop, "lhu a3, 0(s0)"
  check_eq a3, 0x0000c0b8
  pkt nop, nop, nop, "lhu a3, 2(s0)"
  check_eq a3, 0x0000a0b0
  pkt nop, nop, nop, "lw a3, 0(s0)"
  check_eq a3, 0xa0b0c0b8
  li32 a2, 0xc880f596
  pkt nop, nop, nop, "sb a2, 1(s0)"
  pkt nop, nop, nop, "lb a3, 1(s0)"
  check_eq a3, 0xffffff96
  pkt nop, nop, nop, "lbu a3, 1(s0)"
  check_eq a3, 0x00000096
  pkt nop, nop, nop, "lh a3, 0(s0)"
  check_eq a3, 0xffff96b8
  pkt nop, nop, nop, "lh a3, 2(s0)"
  check_eq a3, 0xffffa0b0
  pkt nop, nop, nop, "lhu a3, 0(s0)"
  check_eq a3, 0x000096b8
  pkt nop, nop, nop, "lhu a3, 2(s0)"
  check_eq a3, 0x0000a0b0
  pkt nop, nop, nop, "lw a3, 0(s0)"
  check_eq a3, 0xa0b096b8
  li32 a2, 0xb7ccb7d6
  pkt nop, nop, nop, "sb a2, 2(s0)"
  pkt nop, nop, nop, "lb a3, 2(s0)"
  check_eq a3, 0xffffffd6
  pkt nop, nop, nop, "lbu a3, 2(s0)"
  check_eq a3, 0x000000d6
  pkt nop, nop, nop, "lh a3, 0(s0)"
  check_eq a3, 0xffff96b8
  pkt nop, nop, nop, "lh a3, 2(s0)"
  check_eq a3, 0xffffa0d6
  pkt nop, nop, nop, "lhu a3, 0(s0)"
  check_eq a3, 0x000096b8
  pkt nop, nop, nop, "lhu a3, 2(s0)"
  check_eq a3, 0x0000a0d6
  pkt nop, nop, nop, "lw a3, 0(s0)"
  check_eq a3, 0xa0d696b8
  li32 a2, 0x79027b7a
  pkt nop, nop, nop, "sb a2, 3(s0)"
  pkt nop, nop, nop, "lb a3, 3(s0)"
  check_eq a3, 0x0000007a
  pkt nop, nop, nop, "lbu a3, 3(s0)"
  check_eq a3, 0x0000007a
  pkt nop, nop, nop, "lh a3, 0(s0)"
  check_eq a3, 0xffff96b8
  pkt nop, nop, nop, "lh a3, 2(s0)"
  check_eq a3, 0x00007ad6
  pkt nop, nop, nop, "lhu a3, 0(s0)"
  check_eq a3, 0x000096b8
  pkt nop, nop, nop, "lhu a3, 2(s0)"
  check_eq a3, 0x00007ad6
  pkt nop, nop, nop, "lw a3, 0(s0)"
  check_eq a3, 0x7ad696b8
  li32 a2, 0x0330550f
  pkt nop, nop, nop, "sh a2, 0(s0)"
  pkt nop, nop, nop, "lb a3, 0(s0)"
  check_eq a3, 0x0000000f
  pkt nop, nop, nop, "lbu a3, 0(s0)"
  check_eq a3, 0x0000000f
  pkt nop, nop, nop, "lh a3, 0(s0)"
  check_eq a3, 0x0000550f
  pkt nop, nop, nop, "lh a3, 2(s0)"
  check_eq a3, 0x00007ad6
  pkt nop, nop, nop, "lhu a3, 0(s0)"
  check_eq a3, 0x0000550f
  pkt nop, nop, nop, "lhu a3, 2(s0)"
  check_eq a3, 0x00007ad6
  pkt nop, nop, nop, "lw a3, 0(s0)"
  check_eq a3, 0x7ad6550f
  li32 a2, 0x878de796
  pkt nop, nop, nop, "sh a2, 2(s0)"
  pkt nop, nop, nop, "lb a3, 2(s0)"
  check_eq a3, 0xffffff96
  pkt nop, nop, nop, "lbu a3, 2(s0)"
  check_eq a3, 0x00000096
  pkt nop, nop, nop, "lh a3, 0(s0)"
  check_eq a3, 0x0000550f
  pkt nop, nop, nop, "lh a3, 2(s0)"
  check_eq a3, 0xffffe796
  pkt nop, nop, nop, "lhu a3, 0(s0)"
  check_eq a3, 0x0000550f
  pkt nop, nop, nop, "lhu a3, 2(s0)"
  check_eq a3, 0x0000e796
  pkt nop, nop, nop, "lw a3, 0(s0)"
  check_eq a3, 0xe796550f
  li32 a1, 0xa0b0c0d1
  pkt nop, nop, nop, "sw a1, 4(s0)"
  li32 a2, 0x80d0f2ad
  pkt nop, nop, nop, "sb a2, 4(s0)"
  pkt nop, nop, nop, "lb a3, 4(s0)"
  check_eq a3, 0xffffffad
  pkt nop, nop, nop, "lbu a3, 4(s0)"
  check_eq a3, 0x000000ad
  pkt nop, nop, nop, "lh a3, 4(s0)"
  check_eq a3, 0xffffc0ad
  pkt nop, nop, nop, "lh a3, 6(s0)"
  check_eq a3, 0xffffa0b0
  pkt nop, nop, nop, "lhu a3, 4(s0)"
  check_eq a3, 0x0000c0ad
  pkt nop, nop, nop, "lhu a3, 6(s0)"
  check_eq a3, 0x0000a0b0
  pkt nop, nop, nop, "lw a3, 4(s0)"
  check_eq a3, 0xa0b0c0ad
  li32 a2, 0xeeca8ca8
  pkt nop, nop, nop, "sb a2, 5(s0)"
  pkt nop, nop, nop, "lb a3, 5(s0)"
  check_eq a3, 0xffffffa8
  pkt nop, nop, nop, "lbu a3, 5(s0)"
  check_eq a3, 0x000000a8
  pkt nop, nop, nop, "lh a3, 4(s0)"
  check_eq a3, 0xffffa8ad
  pkt nop, nop, nop, "lh a3, 6(s0)"
  check_eq a3, 0xffffa0b0
  pkt nop, nop, nop, "lhu a3, 4(s0)"
  check_eq a3, 0x0000a8ad
  pkt nop, nop, nop, "lhu a3, 6(s0)"
  check_eq a3, 0x0000a0b0
  pkt nop, nop, nop, "lw a3, 4(s0)"
  check_eq a3, 0xa0b0a8ad
  li32 a2, 0x113b5578
  pkt nop, nop, nop, "sb a2, 6(s0)"
  pkt nop, nop, nop, "lb a3, 6(s0)"
  check_eq a3, 0x00000078
  pkt nop, nop, nop, "lbu a3, 6(s0)"
  check_eq a3, 0x00000078
  pkt nop, nop, nop, "lh a3, 4(s0)"
  check_eq a3, 0xffffa8ad
  pkt nop, nop, nop, "lh a3, 6(s0)"
  check_eq a3, 0xffffa078
  pkt nop, nop, nop, "lhu a3, 4(s0)"
  check_eq a3, 0x0000a8ad
  pkt nop, nop, nop, "lhu a3, 6(s0)"
  check_eq a3, 0x0000a078
  pkt nop, nop, nop, "lw a3, 4(s0)"
  check_eq a3, 0xa078a8ad
  li32 a2, 0xc0d685df
  pkt nop, nop, nop, "sb a2, 7(s0)"
  pkt nop, nop, nop, "lb a3, 7(s0)"
  check_eq a3, 0xffffffdf
  pkt nop, nop, nop, "lbu a3, 7(s0)"
  check_eq a3, 0x000000df
  pkt nop, nop, nop, "lh a3, 4(s0)"
  check_eq a3, 0xffffa8ad
  pkt nop, nop, nop, "lh a3, 6(s0)"
  check_eq a3, 0xffffdf78
  pkt nop, nop, nop, "lhu a3, 4(s0)"
  check_eq a3, 0x0000a8ad
  pkt nop, nop, nop, "lhu a3, 6(s0)"
  check_eq a3, 0x0000df78
  pkt nop, nop, nop, "lw a3, 4(s0)"
  check_eq a3, 0xdf78a8ad
  li32 a2, 0xbb91e5f2
  pkt nop, nop, nop, "sh a2, 4(s0)"
  pkt nop, nop, nop, "lb a3, 4(s0)"
  check_eq a3, 0xfffffff2
  pkt nop, nop, nop, "lbu a3, 4(s0)"
  check_eq a3, 0x000000f2
  pkt nop, nop, nop, "lh a3, 4(s0)"
  check_eq a3, 0xffffe5f2
  pkt nop, nop, nop, "lh a3, 6(s0)"
  check_eq a3, 0xffffdf78
  pkt nop, nop, nop, "lhu a3, 4(s0)"
  check_eq a3, 0x0000e5f2
  pkt nop, nop, nop, "lhu a3, 6(s0)"
  check_eq a3, 0x0000df78
  pkt nop, nop, nop, "lw a3, 4(s0)"
  check_eq a3, 0xdf78e5f2
  li32 a2, 0x6f554a04
  pkt nop, nop, nop, "sh a2, 6(s0)"
  pkt nop, nop, nop, "lb a3, 6(s0)"
  check_eq a3, 0x00000004
  pkt nop, nop, nop, "lbu a3, 6(s0)"
  check_eq a3, 0x00000004
  pkt nop, nop, nop, "lh a3, 4(s0)"
  check_eq a3, 0xffffe5f2
  pkt nop, nop, nop, "lh a3, 6(s0)"
  check_eq a3, 0x00004a04
  pkt nop, nop, nop, "lhu a3, 4(s0)"
  check_eq a3, 0x0000e5f2
  pkt nop, nop, nop, "lhu a3, 6(s0)"
  check_eq a3, 0x00004a04
  pkt nop, nop, nop, "lw a3, 4(s0)"
  check_eq a3, 0x4a04e5f2
  li32 a1, 0xa0b0c0d2
  pkt nop, nop, nop, "sw a1, 8(s0)"
  li32 a2, 0x3d1a2371
  pkt nop, nop, nop, "sb a2, 8(s0)"
  pkt nop, nop, nop, "lb a3, 8(s0)"
  check_eq a3, 0x00000071
  pkt nop, nop, nop, "lbu a3, 8(s0)"
  check_eq a3, 0x00000071
  pkt nop, nop, nop, "lh a3, 8(s0)"
  check_eq a3, 0xffffc071
  pkt nop, nop, nop, "lh a3, 10(s0)"
  check_eq a3, 0xffffa0b0
  pkt nop, nop, nop, "lhu a3, 8(s0)"
  check_eq a3, 0x0000c071
  pkt nop, nop, nop, "lhu a3, 10(s0)"
  check_eq a3, 0x0000a0b0
  pkt nop, nop, nop, "lw a3, 8(s0)"
  check_eq a3, 0xa0b0c071
  li32 a2, 0x6822043b
  pkt nop, nop, nop, "sb a2, 9(s0)"
  pkt nop, nop, nop, "lb a3, 9(s0)"
  check_eq a3, 0x0000003b
  pkt nop, nop, nop, "lbu a3, 9(s0)"
  check_eq a3, 0x0000003b
  pkt nop, nop, nop, "lh a3, 8(s0)"
  check_eq a3, 0x00003b71
  pkt nop, nop, nop, "lh a3, 10(s0)"
  check_eq a3, 0xffffa0b0
  pkt nop, nop, nop, "lhu a3, 8(s0)"
  check_eq a3, 0x00003b71
  pkt nop, nop, nop, "lhu a3, 10(s0)"
  check_eq a3, 0x0000a0b0
  pkt nop, nop, nop, "lw a3, 8(s0)"
  check_eq a3, 0xa0b03b71
  li32 a2, 0x08385020
  pkt nop, nop, nop, "sb a2, 10(s0)"
  pkt nop, nop, nop, "lb a3, 10(s0)"
  check_eq a3, 0x00000020
  pkt nop, nop, nop, "lbu a3, 10(s0)"
  check_eq a3, 0x00000020
  pkt nop, nop, nop, "lh a3, 8(s0)"
  check_eq a3, 0x00003b71
  pkt nop, nop, nop, "lh a3, 10(s0)"
  check_eq a3, 0xffffa020
  pkt nop, nop, nop, "lhu a3, 8(s0)"
  check_eq a3, 0x00003b71
  pkt nop, nop, nop, "lhu a3, 10(s0)"
  check_eq a3, 0x0000a020
  pkt nop, nop, nop, "lw a3, 8(s0)"
  check_eq a3, 0xa0203b71
  li32 a2, 0x0a473a6a
  pkt nop, nop, nop, "sb a2, 11(s0)"
  pkt nop, nop, nop, "lb a3, 11(s0)"
  check_eq a3, 0x0000006a
  pkt nop, nop, nop, "lbu a3, 11(s0)"
  check_eq a3, 0x0000006a
  pkt nop, nop, nop, "lh a3, 8(s0)"
  check_eq a3, 0x00003b71
  pkt nop, nop, nop, "lh a3, 10(s0)"
  check_eq a3, 0x00006a20
  pkt nop, nop, nop, "lhu a3, 8(s0)"
  check_eq a3, 0x00003b71
  pkt nop, nop, nop, "lhu a3, 10(s0)"
  check_eq a3, 0x00006a20
  pkt nop, nop, nop, "lw a3, 8(s0)"
  check_eq a3, 0x6a203b71
  li32 a2, 0x9da5b6a7
  pkt nop, nop, nop, "sh a2, 8(s0)"
  pkt nop, nop, nop, "lb a3, 8(s0)"
  check_eq a3, 0xffffffa7
  pkt nop, nop, nop, "lbu a3, 8(s0)"
  check_eq a3, 0x000000a7
  pkt nop, nop, nop, "lh a3, 8(s0)"
  check_eq a3, 0xffffb6a7
  pkt nop, nop, nop, "lh a3, 10(s0)"
  check_eq a3, 0x00006a20
  pkt nop, nop, nop, "lhu a3, 8(s0)"
  check_eq a3, 0x0000b6a7
  pkt nop, nop, nop, "lhu a3, 10(s0)"
  check_eq a3, 0x00006a20
  pkt nop, nop, nop, "lw a3, 8(s0)"
  check_eq a3, 0x6a20b6a7
  li32 a2, 0x701a6a12
  pkt nop, nop, nop, "sh a2, 10(s0)"
  pkt nop, nop, nop, "lb a3, 10(s0)"
  check_eq a3, 0x00000012
  pkt nop, nop, nop, "lbu a3, 10(s0)"
  check_eq a3, 0x00000012
  pkt nop, nop, nop, "lh a3, 8(s0)"
  check_eq a3, 0xffffb6a7
  pkt nop, nop, nop, "lh a3, 10(s0)"
  check_eq a3, 0x00006a12
  pkt nop, nop, nop, "lhu a3, 8(s0)"
  check_eq a3, 0x0000b6a7
  pkt nop, nop, nop, "lhu a3, 10(s0)"
  check_eq a3, 0x00006a12
  pkt nop, nop, nop, "lw a3, 8(s0)"
  check_eq a3, 0x6a12b6a7
  li32 a1, 0xa0b0c0d3
  pkt nop, nop, nop, "sw a1, 12(s0)"
  li32 a2, 0xa7a1d482
  pkt nop, nop, nop, "sb a2, 12(s0)"
  pkt nop, nop, nop, "lb a3, 12(s0)"
  check_eq a3, 0xffffff82
  pkt nop, nop, nop, "lbu a3, 12(s0)"
  check_eq a3, 0x00000082
  pkt nop, nop, nop, "lh a3, 12(s0)"
  check_eq a3, 0xffffc082
  pkt nop, nop, nop, "lh a3, 14(s0)"
  check_eq a3, 0xffffa0b0
  pkt nop, nop, nop, "lhu a3, 12(s0)"
  check_eq a3, 0x0000c082
  pkt nop, nop, nop, "lhu a3, 14(s0)"
  check_eq a3, 0x0000a0b0
  pkt nop, nop, nop, "lw a3, 12(s0)"
  check_eq a3, 0xa0b0c082
  li32 a2, 0x16251174
  pkt nop, nop, nop, "sb a2, 13(s0)"
  pkt nop, nop, nop, "lb a3, 13(s0)"
  check_eq a3, 0x00000074
  pkt nop, nop, nop, "lbu a3, 13(s0)"
  check_eq a3, 0x00000074
  pkt nop, nop, nop, "lh a3, 12(s0)"
  check_eq a3, 0x00007482
  pkt nop, nop, nop, "lh a3, 14(s0)"
  check_eq a3, 0xffffa0b0
  pkt nop, nop, nop, "lhu a3, 12(s0)"
  check_eq a3, 0x00007482
  pkt nop, nop, nop, "lhu a3, 14(s0)"
  check_eq a3, 0x0000a0b0
  pkt nop, nop, nop, "lw a3, 12(s0)"
  check_eq a3, 0xa0b07482
  li32 a2, 0xed8dbab6
  pkt nop, nop, nop, "sb a2, 14(s0)"
  pkt nop, nop, nop, "lb a3, 14(s0)"
  check_eq a3, 0xffffffb6
  pkt nop, nop, nop, "lbu a3, 14(s0)"
  check_eq a3, 0x000000b6
  pkt nop, nop, nop, "lh a3, 12(s0)"
  check_eq a3, 0x00007482
  pkt nop, nop, nop, "lh a3, 14(s0)"
  check_eq a3, 0xffffa0b6
  pkt nop, nop, nop, "lhu a3, 12(s0)"
  check_eq a3, 0x00007482
  pkt nop, nop, nop, "lhu a3, 14(s0)"
  check_eq a3, 0x0000a0b6
  pkt nop, nop, nop, "lw a3, 12(s0)"
  check_eq a3, 0xa0b67482
  li32 a2, 0xa9bdc286
  pkt nop, nop, nop, "sb a2, 15(s0)"
  pkt nop, nop, nop, "lb a3, 15(s0)"
  check_eq a3, 0xffffff86
  pkt nop, nop, nop, "lbu a3, 15(s0)"
  check_eq a3, 0x00000086
  pkt nop, nop, nop, "lh a3, 12(s0)"
  check_eq a3, 0x00007482
  pkt nop, nop, nop, "lh a3, 14(s0)"
  check_eq a3, 0xffff86b6
  pkt nop, nop, nop, "lhu a3, 12(s0)"
  check_eq a3, 0x00007482
  pkt nop, nop, nop, "lhu a3, 14(s0)"
  check_eq a3, 0x000086b6
  pkt nop, nop, nop, "lw a3, 12(s0)"
  check_eq a3, 0x86b67482
  li32 a2, 0x57493240
  pkt nop, nop, nop, "sh a2, 12(s0)"
  pkt nop, nop, nop, "lb a3, 12(s0)"
  check_eq a3, 0x00000040
  pkt nop, nop, nop, "lbu a3, 12(s0)"
  check_eq a3, 0x00000040
  pkt nop, nop, nop, "lh a3, 12(s0)"
  check_eq a3, 0x00003240
  pkt nop, nop, nop, "lh a3, 14(s0)"
  check_eq a3, 0xffff86b6
  pkt nop, nop, nop, "lhu a3, 12(s0)"
  check_eq a3, 0x00003240
  pkt nop, nop, nop, "lhu a3, 14(s0)"
  check_eq a3, 0x000086b6
  pkt nop, nop, nop, "lw a3, 12(s0)"
  check_eq a3, 0x86b63240
  li32 a2, 0xa6aed4ee
  pkt nop, nop, nop, "sh a2, 14(s0)"
  pkt nop, nop, nop, "lb a3, 14(s0)"
  check_eq a3, 0xffffffee
  pkt nop, nop, nop, "lbu a3, 14(s0)"
  check_eq a3, 0x000000ee
  pkt nop, nop, nop, "lh a3, 12(s0)"
  check_eq a3, 0x00003240
  pkt nop, nop, nop, "lh a3, 14(s0)"
  check_eq a3, 0xffffd4ee
  pkt nop, nop, nop, "lhu a3, 12(s0)"
  check_eq a3, 0x00003240
  pkt nop, nop, nop, "lhu a3, 14(s0)"
  check_eq a3, 0x0000d4ee
  pkt nop, nop, nop, "lw a3, 12(s0)"
  check_eq a3, 0xd4ee3240

# consecutive words walk the banks, loads in reverse order
  li32 a1, 0x2fd940bb
  pkt nop, nop, nop, "sw a1, 32(s0)"
  li32 a1, 0xaa448655
  pkt nop, nop, nop, "sw a1, 36(s0)"
  li32 a1, 0x0981fa59
  pkt nop, nop, nop, "sw a1, 40(s0)"
  li32 a1, 0x784e1ea4
  pkt nop, nop, nop, "sw a1, 44(s0)"
  li32 a1, 0xddaaad70
  pkt nop, nop, nop, "sw a1, 48(s0)"
  li32 a1, 0xd1f4fb87
  pkt nop, nop, nop, "sw a1, 52(s0)"
  li32 a1, 0x3c202fb0
  pkt nop, nop, nop, "sw a1, 56(s0)"
  li32 a1, 0x131a83dc
  pkt nop, nop, nop, "sw a1, 60(s0)"
  pkt nop, nop, nop, "lw a2, 60(s0)"
  check_eq a2, 0x131a83dc
  pkt nop, nop, nop, "lw a2, 56(s0)"
  check_eq a2, 0x3c202fb0
  pkt nop, nop, nop, "lw a2, 52(s0)"
  check_eq a2, 0xd1f4fb87
  pkt nop, nop, nop, "lw a2, 48(s0)"
  check_eq a2, 0xddaaad70
  pkt nop, nop, nop, "lw a2, 44(s0)"
  check_eq a2, 0x784e1ea4
  pkt nop, nop, nop, "lw a2, 40(s0)"
  check_eq a2, 0x0981fa59
  pkt nop, nop, nop, "lw a2, 36(s0)"
  check_eq a2, 0xaa448655
  pkt nop, nop, nop, "lw a2, 32(s0)"
  check_eq a2, 0x2fd940bb

# first and last words of the d-tcm
  li32 s2, DKD_DTCM_BASE
  li32 s3, DKD_DTCM_BASE + DKD_DTCM_SIZE - 4
  li32 a1, 0x0badf00d
  li32 a2, 0xfeedface
  pkt nop, nop, nop, "sw a1, 0(s2)"
  pkt nop, nop, nop, "sw a2, 0(s3)"
  pkt nop, nop, nop, "lw a3, 0(s2)"
  check_eq a3, 0x0badf00d
  pkt nop, nop, nop, "lw a3, 0(s3)"
  check_eq a3, 0xfeedface
  pkt nop, nop, nop, "lbu a3, 3(s3)"
  check_eq a3, 0x000000fe

# negative offsets
  li32 a1, 0x600dcafe
  pkt nop, nop, nop, "sw a1, -4(s0)"
  pkt "addi a2, s0, 2044", nop, nop, nop
  pkt nop, nop, nop, "lw a3, -2048(a2)"
  check_eq a3, 0x600dcafe

  pkt nop, nop, nop, "jal x0, test_pass"

  test_end
