# ============================================================================
# t_amo.S : AMOs, LR and SC, local and remote, and reservation loss
# ============================================================================

#include "nk_test.h"

.macro AMOS base
  li    a0, 10
  sd    a0, 0(\base)
  li    a1, 5
  amoadd.d a2, a1, (\base)
  CHECK a2, 10
  ld    a3, 0(\base)
  CHECK a3, 15
  li    a1, -20
  amomin.d a2, a1, (\base)
  CHECK a2, 15
  amomaxu.d a2, a1, (\base)
  CHECK a2, -20
  amominu.d a2, a0, (\base)
  CHECK a2, -20
  amomax.d a2, a1, (\base)
  CHECK a2, 10
  li    a1, 0xff
  amoand.d a2, a1, (\base)
  CHECK a2, 10
  amoor.d a2, a1, (\base)
  CHECK a2, 10
  amoxor.d a2, a1, (\base)
  CHECK a2, 0xff
  amoswap.d a2, a0, (\base)
  CHECK a2, 0
  ld    a3, 0(\base)
  CHECK a3, 10
  # word forms on the upper half, sign extended
  li    a1, 0x80000000
  sw    a1, 4(\base)
  addi  t0, \base, 4
  li    a1, 1
  amoadd.w a2, a1, (t0)
  CHECK a2, 0xffffffff80000000
  lw    a3, 4(\base)
  CHECK a3, 0xffffffff80000001
  li    a1, 7
  amomax.w a2, a1, (t0)
  CHECK a2, 0xffffffff80000001
  amominu.w a2, a1, (t0)
  CHECK a2, 7
  lwu   a3, 4(\base)
  CHECK a3, 7
  ld    a3, 0(\base)
  CHECK a3, 0x000000070000000a
.endm

  TEST_START
  la    t0, handler
  csrw  mtvec, t0

  # ---------------------------------------------------------------- AMOs, local and another tile
  TEST(1)
  la    s0, buffer
  AMOS  s0
  TEST(2)
  li    s0, TILE1_BASE
  AMOS  s0

  # ---------------------------------------------------------------- LR and SC
  TEST(3)
  la    s0, buffer
  li    a0, 100
  sd    a0, 8(s0)
  addi  s1, s0, 8
  lr.d  a1, (s1)
  addi  a1, a1, 1
  sc.d  a2, a1, (s1)
  CHECK a2, 0
  ld    a3, 8(s0)
  CHECK a3, 101

  # SC without a reservation fails in the core
  TEST(4)
  sc.d  a2, a1, (s1)
  CHECK a2, 1
  ld    a3, 8(s0)
  CHECK a3, 101

  # SC to another address fails in the core
  TEST(5)
  lr.d  a1, (s1)
  addi  t0, s1, 8
  sc.d  a2, a1, (t0)
  CHECK a2, 1
  sc.d  a2, a1, (s1)
  CHECK a2, 1

  # A store to the reserved word makes the home fail the SC
  TEST(6)
  lr.w  a1, (s1)
  li    t0, 55
  sw    t0, 0(s1)
  sc.w  a2, a1, (s1)
  CHECK a2, 1
  lw    a3, 0(s1)
  CHECK a3, 55

  # A trap between LR and SC fails the SC
  TEST(7)
  lr.d  a1, (s1)
  ecall
  sc.d  a2, a1, (s1)
  CHECK a2, 1

  # LR and SC on another tile, with a retry loop
  TEST(8)
  li    s1, TILE1_BASE
  sd    zero, 64(s1)
  addi  s1, s1, 64
  li    a4, 0
1:
  lr.d  a1, (s1)
  addi  a1, a1, 3
  sc.d  a2, a1, (s1)
  bnez  a2, 1b
  addi  a4, a4, 1
  li    t0, 5
  blt   a4, t0, 1b
  ld    a3, 0(s1)
  CHECK a3, 15

  # An AMO result used at once, and a load right behind it
  TEST(9)
  la    s0, buffer
  sd    zero, 16(s0)
  addi  s1, s0, 16
  li    a0, 4
  amoadd.d a1, a0, (s1)
  amoadd.d a1, a0, (s1)
  add   a2, a1, a1
  ld    a3, 0(s1)
  CHECK a2, 8
  CHECK a3, 8

  # An SC that fails in the core still faults outside tile memory
  TEST(10)
  li    s11, 0
  li    s2, 0x80001000
  sc.d  a2, a1, (s2)
  CHECK s11, 7
  li    s11, 0
  lr.d  a1, (s1)
  sc.w  a2, a1, (s2)
  CHECK s11, 7

  PASS

handler:
  csrr  s11, mcause
  csrr  t0, mepc
  addi  t0, t0, 4
  csrw  mepc, t0
  mret

  .data
  .align 6
buffer:
  .space 64
