# ============================================================================
# t_alu.S : integer ALU, W forms, immediates and bypass chains
# ============================================================================

#include "nk_test.h"

  TEST_START

  # ---------------------------------------------------------------- register-register
  TEST(1)
  li    a0, 0x123456789abcdef0
  li    a1, 0x0fedcba987654321
  li    a5, 0xfedcba9876543210
  add   a2, a0, a1
  CHECK a2, 0x2222222222222211
  sub   a2, a0, a1
  CHECK a2, 0x02468acf13579bcf
  xor   a2, a0, a1
  CHECK a2, 0x1dd99dd11dd99dd1
  or    a2, a0, a1
  CHECK a2, 0x1ffddff99ffddff1
  and   a2, a0, a1
  CHECK a2, 0x0224422882244220
  sll   a2, a0, a1
  CHECK a2, 0x3579bde000000000
  srl   a2, a5, a1
  CHECK a2, 0x7f6e5d4c
  sra   a2, a5, a1
  CHECK a2, 0xffffffffff6e5d4c
  slt   a2, a5, a0
  CHECK a2, 1
  sltu  a2, a5, a0
  CHECK a2, 0

  # ---------------------------------------------------------------- immediates
  TEST(2)
  addi  a2, a0, -2048
  CHECK a2, 0x123456789abcd6f0
  xori  a2, a0, -1
  CHECK a2, 0xedcba9876543210f
  slli  a2, a0, 63
  CHECK a2, 0
  srli  a2, a5, 60
  CHECK a2, 0xf
  srai  a2, a5, 60
  CHECK a2, -1
  slti  a2, a5, -1
  CHECK a2, 1
  sltiu a2, a5, -1
  CHECK a2, 1
  ori   a2, zero, 0x7ff
  CHECK a2, 0x7ff
  andi  a2, a5, 0x0f0
  CHECK a2, 0x010

  # ---------------------------------------------------------------- word forms
  TEST(3)
  li    a3, 0x87654321
  addw  a2, a0, a1
  CHECK a2, 0x22222211
  subw  a2, a0, a1
  CHECK a2, 0x13579bcf
  sllw  a2, a0, a1
  CHECK a2, 0x3579bde0
  li    a4, 1
  sraw  a2, a3, a4
  CHECK a2, 0xffffffffc3b2a190
  li    a4, 4
  srlw  a2, a3, a4
  CHECK a2, 0x08765432
  sraiw a2, a3, 4
  CHECK a2, 0xfffffffff8765432
  srliw a2, a3, 31
  CHECK a2, 1
  slliw a2, a3, 4
  CHECK a2, 0x76543210
  addw  a2, a3, a3
  CHECK a2, 0x0eca8642
  addiw a2, a0, 2047
  CHECK a2, 0xffffffff9abce6ef

  # ---------------------------------------------------------------- upper immediates
  TEST(4)
  lui   a2, 0x80000
  CHECK a2, 0xffffffff80000000
  lui   a2, 0x7ffff
  CHECK a2, 0x7ffff000
1:
  auipc a2, 0
  la    a3, 1b
  bne   a2, a3, test_fail
  auipc a2, 0x1
  sub   a2, a2, a3
  CHECK a2, 0x1010

  # ---------------------------------------------------------------- bypass chains
  TEST(5)
  li    a0, 3
  add   a0, a0, a0
  addi  a0, a0, 1
  add   a0, a0, a0
  addi  a0, a0, 1
  add   a0, a0, a0
  addi  a0, a0, 1
  add   a0, a0, a0
  addi  a0, a0, 1
  add   a0, a0, a0
  addi  a0, a0, 1
  add   a0, a0, a0
  addi  a0, a0, 1
  CHECK a0, 0xff

  TEST(6)
  li    a0, 10
  li    a1, 20
  add   a2, a0, a1
  nop
  add   a3, a2, a0
  nop
  nop
  add   a4, a3, a2
  add   a5, a4, a3
  sub   a6, a5, a4
  CHECK a6, 40
  CHECK a5, 110

  # ---------------------------------------------------------------- x0
  TEST(7)
  addi  zero, zero, 5
  add   a2, zero, zero
  CHECK a2, 0
  li    zero, 0x55
  CHECK zero, 0

  PASS
