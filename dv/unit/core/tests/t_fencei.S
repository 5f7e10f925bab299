# ============================================================================
# t_fencei.S : self-modifying code made visible by FENCE.I
# ============================================================================

#include "nk_test.h"

#define LI_A0(v)  (((v) << 20) | 0x00000513)

  TEST_START

  TEST(1)
  call  patch
  CHECK a0, 1

  TEST(2)
  la    t0, patch
  li    t1, LI_A0(2)
  sw    t1, 0(t0)
  fence.i
  call  patch
  CHECK a0, 2

  TEST(3)
  li    s0, 0
  li    s1, 3
1:
  la    t0, patch
  li    t1, LI_A0(0)
  or    t1, t1, zero
  slli  t2, s1, 20
  or    t1, t1, t2
  sw    t1, 0(t0)
  fence.i
  call  patch
  add   s0, s0, a0
  addi  s1, s1, 1
  li    t3, 10
  blt   s1, t3, 1b
  CHECK s0, 42

  # A line filled long before the store is dropped by FENCE.I too.
  TEST(4)
  call  far_patch
  CHECK a0, 7
  la    t0, far_patch
  li    t1, LI_A0(9)
  sw    t1, 0(t0)
  fence.i
  call  far_patch
  CHECK a0, 9

  PASS

  .align 6
patch:
  li    a0, 1
  ret

  .align 12
far_patch:
  li    a0, 7
  ret
