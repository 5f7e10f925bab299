# ============================================================================
# t_muldiv.S : multiply and divide results, corner cases and back-to-back use
# ============================================================================

#include "nk_test.h"

  TEST_START

  # ---------------------------------------------------------------- operands 1
  TEST(1)
  li    a0, 0x9abcdef012345678
  li    a1, 0x123456789abcdef
  mul   a2, a0, a1
  CHECK a2, 0xd1b9ae38e242d208
  mulh  a2, a0, a1
  CHECK a2, 0xff8cc93d5e8436ff
  mulhsu a2, a0, a1
  CHECK a2, 0xff8cc93d5e8436ff
  mulhu a2, a0, a1
  CHECK a2, 0xb00ea4e83004ee
  mulw  a2, a0, a1
  CHECK a2, 0xffffffffe242d208
  div   a2, a0, a1
  CHECK a2, 0xffffffffffffffa7
  divu  a2, a0, a1
  CHECK a2, 0x87
  rem   a2, a0, a1
  CHECK a2, 0xffffffeeeeeeee8f
  remu  a2, a0, a1
  CHECK a2, 0x1234556789abd6f
  divw  a2, a0, a1
  CHECK a2, 0x0
  divuw a2, a0, a1
  CHECK a2, 0x0
  remw  a2, a0, a1
  CHECK a2, 0x12345678
  remuw a2, a0, a1
  CHECK a2, 0x12345678

  # ---------------------------------------------------------------- operands 2
  TEST(2)
  li    a0, 0x123456789abcdef
  li    a1, 0x9abcdef012345678
  mul   a2, a0, a1
  CHECK a2, 0xd1b9ae38e242d208
  mulh  a2, a0, a1
  CHECK a2, 0xff8cc93d5e8436ff
  mulhsu a2, a0, a1
  CHECK a2, 0xb00ea4e83004ee
  mulhu a2, a0, a1
  CHECK a2, 0xb00ea4e83004ee
  mulw  a2, a0, a1
  CHECK a2, 0xffffffffe242d208
  div   a2, a0, a1
  CHECK a2, 0x0
  divu  a2, a0, a1
  CHECK a2, 0x0
  rem   a2, a0, a1
  CHECK a2, 0x123456789abcdef
  remu  a2, a0, a1
  CHECK a2, 0x123456789abcdef
  divw  a2, a0, a1
  CHECK a2, 0xfffffffffffffffa
  divuw a2, a0, a1
  CHECK a2, 0x7
  remw  a2, a0, a1
  CHECK a2, 0xfffffffff6e5d4bf
  remuw a2, a0, a1
  CHECK a2, 0xa3d70a7

  # ---------------------------------------------------------------- operands 3
  TEST(3)
  li    a0, 0x9abcdef012345678
  li    a1, 0xfffffffffffffff3
  mul   a2, a0, a1
  CHECK a2, 0x2468adcf13579be8
  mulh  a2, a0, a1
  CHECK a2, 0x5
  mulhsu a2, a0, a1
  CHECK a2, 0x9abcdef01234567d
  mulhu a2, a0, a1
  CHECK a2, 0x9abcdef012345670
  mulw  a2, a0, a1
  CHECK a2, 0x13579be8
  div   a2, a0, a1
  CHECK a2, 0x7ca163c4d5e6f80
  divu  a2, a0, a1
  CHECK a2, 0x0
  rem   a2, a0, a1
  CHECK a2, 0xfffffffffffffff8
  remu  a2, a0, a1
  CHECK a2, 0x9abcdef012345678
  divw  a2, a0, a1
  CHECK a2, 0xfffffffffe998332
  divuw a2, a0, a1
  CHECK a2, 0x0
  remw  a2, a0, a1
  CHECK a2, 0x2
  remuw a2, a0, a1
  CHECK a2, 0x12345678

  # ---------------------------------------------------------------- operands 4
  TEST(4)
  li    a0, 0xfffffffffffffff3
  li    a1, 0x7
  mul   a2, a0, a1
  CHECK a2, 0xffffffffffffffa5
  mulh  a2, a0, a1
  CHECK a2, 0xffffffffffffffff
  mulhsu a2, a0, a1
  CHECK a2, 0xffffffffffffffff
  mulhu a2, a0, a1
  CHECK a2, 0x6
  mulw  a2, a0, a1
  CHECK a2, 0xffffffffffffffa5
  div   a2, a0, a1
  CHECK a2, 0xffffffffffffffff
  divu  a2, a0, a1
  CHECK a2, 0x2492492492492490
  rem   a2, a0, a1
  CHECK a2, 0xfffffffffffffffa
  remu  a2, a0, a1
  CHECK a2, 0x3
  divw  a2, a0, a1
  CHECK a2, 0xffffffffffffffff
  divuw a2, a0, a1
  CHECK a2, 0x24924922
  remw  a2, a0, a1
  CHECK a2, 0xfffffffffffffffa
  remuw a2, a0, a1
  CHECK a2, 0x5

  # ---------------------------------------------------------------- operands 5
  TEST(5)
  li    a0, 0x8000000000000000
  li    a1, 0xffffffffffffffff
  mul   a2, a0, a1
  CHECK a2, 0x8000000000000000
  mulh  a2, a0, a1
  CHECK a2, 0x0
  mulhsu a2, a0, a1
  CHECK a2, 0x8000000000000000
  mulhu a2, a0, a1
  CHECK a2, 0x7fffffffffffffff
  mulw  a2, a0, a1
  CHECK a2, 0x0
  div   a2, a0, a1
  CHECK a2, 0x8000000000000000
  divu  a2, a0, a1
  CHECK a2, 0x0
  rem   a2, a0, a1
  CHECK a2, 0x0
  remu  a2, a0, a1
  CHECK a2, 0x8000000000000000
  divw  a2, a0, a1
  CHECK a2, 0x0
  divuw a2, a0, a1
  CHECK a2, 0x0
  remw  a2, a0, a1
  CHECK a2, 0x0
  remuw a2, a0, a1
  CHECK a2, 0x0

  # ---------------------------------------------------------------- operands 6
  TEST(6)
  li    a0, 0x9abcdef012345678
  li    a1, 0x0
  mul   a2, a0, a1
  CHECK a2, 0x0
  mulh  a2, a0, a1
  CHECK a2, 0x0
  mulhsu a2, a0, a1
  CHECK a2, 0x0
  mulhu a2, a0, a1
  CHECK a2, 0x0
  mulw  a2, a0, a1
  CHECK a2, 0x0
  div   a2, a0, a1
  CHECK a2, 0xffffffffffffffff
  divu  a2, a0, a1
  CHECK a2, 0xffffffffffffffff
  rem   a2, a0, a1
  CHECK a2, 0x9abcdef012345678
  remu  a2, a0, a1
  CHECK a2, 0x9abcdef012345678
  divw  a2, a0, a1
  CHECK a2, 0xffffffffffffffff
  divuw a2, a0, a1
  CHECK a2, 0xffffffffffffffff
  remw  a2, a0, a1
  CHECK a2, 0x12345678
  remuw a2, a0, a1
  CHECK a2, 0x12345678

  # ---------------------------------------------------------------- operands 7
  TEST(7)
  li    a0, 0x80000000
  li    a1, 0xffffffffffffffff
  mul   a2, a0, a1
  CHECK a2, 0xffffffff80000000
  mulh  a2, a0, a1
  CHECK a2, 0xffffffffffffffff
  mulhsu a2, a0, a1
  CHECK a2, 0x7fffffff
  mulhu a2, a0, a1
  CHECK a2, 0x7fffffff
  mulw  a2, a0, a1
  CHECK a2, 0xffffffff80000000
  div   a2, a0, a1
  CHECK a2, 0xffffffff80000000
  divu  a2, a0, a1
  CHECK a2, 0x0
  rem   a2, a0, a1
  CHECK a2, 0x0
  remu  a2, a0, a1
  CHECK a2, 0x80000000
  divw  a2, a0, a1
  CHECK a2, 0xffffffff80000000
  divuw a2, a0, a1
  CHECK a2, 0x0
  remw  a2, a0, a1
  CHECK a2, 0x0
  remuw a2, a0, a1
  CHECK a2, 0xffffffff80000000

  # ---------------------------------------------------------------- operands 8
  TEST(8)
  li    a0, 0x7ffffff5
  li    a1, 0x13
  mul   a2, a0, a1
  CHECK a2, 0x97fffff2f
  mulh  a2, a0, a1
  CHECK a2, 0x0
  mulhsu a2, a0, a1
  CHECK a2, 0x0
  mulhu a2, a0, a1
  CHECK a2, 0x0
  mulw  a2, a0, a1
  CHECK a2, 0x7fffff2f
  div   a2, a0, a1
  CHECK a2, 0x6bca1ae
  divu  a2, a0, a1
  CHECK a2, 0x6bca1ae
  rem   a2, a0, a1
  CHECK a2, 0xb
  remu  a2, a0, a1
  CHECK a2, 0xb
  divw  a2, a0, a1
  CHECK a2, 0x6bca1ae
  divuw a2, a0, a1
  CHECK a2, 0x6bca1ae
  remw  a2, a0, a1
  CHECK a2, 0xb
  remuw a2, a0, a1
  CHECK a2, 0xb

  # ---------------------------------------------------------------- dependent chains
  TEST(20)
  li    a0, 3
  mul   a1, a0, a0
  mul   a2, a1, a0
  add   a3, a2, a1
  mul   a4, a3, a3
  CHECK a4, 1296
  li    a5, 1000
  divu  a6, a5, a0
  mul   a7, a6, a0
  sub   a7, a5, a7
  CHECK a7, 1
  rem   a6, a5, a6
  CHECK a6, 1

  TEST(21)
  li    a0, 7
  li    a1, 0
1:
  mul   a2, a0, a0
  addi  a0, a0, 1
  add   a1, a1, a2
  li    a3, 12
  blt   a0, a3, 1b
  CHECK a1, 415

  PASS
