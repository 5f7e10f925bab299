# ============================================================================
# t_mem.S : loads and stores of every size, local and remote, load use
# ============================================================================

#include "nk_test.h"

.macro SIZES base
  li    a0, 0x8877665544332211
  sd    a0, 0(\base)
  lb    a1, 7(\base)
  CHECK a1, 0xffffffffffffff88
  lbu   a1, 7(\base)
  CHECK a1, 0x88
  lb    a1, 0(\base)
  CHECK a1, 0x11
  lh    a1, 6(\base)
  CHECK a1, 0xffffffffffff8877
  lhu   a1, 6(\base)
  CHECK a1, 0x8877
  lh    a1, 2(\base)
  CHECK a1, 0x4433
  lw    a1, 4(\base)
  CHECK a1, 0xffffffff88776655
  lwu   a1, 4(\base)
  CHECK a1, 0x88776655
  lw    a1, 0(\base)
  CHECK a1, 0x44332211
  ld    a1, 0(\base)
  CHECK a1, 0x8877665544332211
  li    a2, 0xa1
  sb    a2, 1(\base)
  li    a2, 0xb2c3
  sh    a2, 2(\base)
  li    a2, 0xd4e5f607
  sw    a2, 4(\base)
  ld    a1, 0(\base)
  CHECK a1, 0xd4e5f607b2c3a111
.endm

  TEST_START

  # ---------------------------------------------------------------- sizes, local
  TEST(1)
  la    s0, buffer
  SIZES s0

  # ---------------------------------------------------------------- sizes, another tile
  TEST(2)
  li    s0, TILE1_BASE
  SIZES s0

  # ---------------------------------------------------------------- sizes, DRAM
  TEST(3)
  li    s0, DRAM_DATA
  SIZES s0

  # ---------------------------------------------------------------- load use at distance 1 to 3
  TEST(4)
  la    s0, buffer
  li    a0, 21
  sd    a0, 8(s0)
  ld    a1, 8(s0)
  add   a2, a1, a1
  CHECK a2, 42
  ld    a1, 8(s0)
  nop
  add   a2, a1, a1
  CHECK a2, 42
  ld    a1, 8(s0)
  nop
  nop
  add   a2, a1, a1
  CHECK a2, 42
  ld    a1, 8(s0)
  nop
  nop
  nop
  add   a2, a1, a1
  CHECK a2, 42
  ld    a1, 8(s0)
  nop
  nop
  beq   a1, a0, 1f
  j     test_fail
1:
  ld    a1, 8(s0)
  nop
  nop
  mul   a2, a1, a0
  CHECK a2, 441
  ld    a1, 8(s0)
  nop
  nop
  sd    a1, 16(s0)
  ld    a3, 16(s0)
  CHECK a3, 21

  # ---------------------------------------------------------------- late load against a newer write
  TEST(5)
  li    s1, DRAM_DATA
  li    a0, 0x5555
  sd    a0, 64(s1)
  fence
  ld    a5, 64(s1)
  li    a5, 1
  nop
  nop
  nop
  CHECK a5, 1
  ld    a5, 64(s1)
  ld    a5, 8(s0)
  nop
  CHECK a5, 21
  ld    a5, 64(s1)
  addi  a5, zero, 9
  addi  a5, a5, 1
  CHECK a5, 10

  # ---------------------------------------------------------------- four loads outstanding, then a fifth
  TEST(6)
  li    a0, 1
  sd    a0, 0(s1)
  li    a0, 2
  sd    a0, 8(s1)
  li    a0, 4
  sd    a0, 16(s1)
  li    a0, 8
  sd    a0, 24(s1)
  li    a0, 16
  sd    a0, 32(s1)
  ld    a0, 0(s1)
  ld    a1, 8(s1)
  ld    a2, 16(s1)
  ld    a3, 24(s1)
  ld    a4, 32(s1)
  add   a0, a0, a1
  add   a0, a0, a2
  add   a0, a0, a3
  add   a0, a0, a4
  CHECK a0, 31

  # ---------------------------------------------------------------- error responses
  TEST(7)
  li    a0, -1
  li    t0, BUS_ERROR
  ld    a0, 0(t0)
  CHECK a0, 0
  sd    a0, 8(t0)
  fence

  # ---------------------------------------------------------------- loads to x0 and a fence
  TEST(8)
  ld    zero, 0(s1)
  lw    zero, 0(s0)
  fence
  ld    a0, 0(s1)
  CHECK a0, 1

  # ---------------------------------------------------------------- store then load, remote
  TEST(9)
  li    a0, 0x1234
  sw    a0, 40(s1)
  lw    a1, 40(s1)
  CHECK a1, 0x1234
  li    a0, 0x77
  sb    a0, 41(s1)
  lhu   a1, 40(s1)
  CHECK a1, 0x7734

  PASS

  .data
  .align 6
buffer:
  .space 64
