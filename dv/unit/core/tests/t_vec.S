# ============================================================================
# t_vec.S : vector dispatch, vector CSRs, scalar results and vector faults
# ============================================================================

#include "nk_test.h"

#define HOLE         0x04000000
#define ABOVE_SPACE  0xffffff0080000840

  TEST_START
  la    t0, handler
  csrw  mtvec, t0
  li    s2, -1

  # ---------------------------------------------------------------- VS off
  TEST(1)
o1:
  vsetvli t0, a0, e16, m4, ta, ma
  CHECK s2, 2
  la    t0, o1
  bne   s3, t0, test_fail
  lw    t1, 0(t0)
  bne   s4, t1, test_fail
  li    s2, -1
o2:
  csrr  a0, vl
  CHECK s2, 2
  li    s2, -1

  # ---------------------------------------------------------------- vsetvl family
  TEST(2)
  li    t0, 0x200
  csrs  mstatus, t0
  li    a0, 200
  vsetvli t1, a0, e16, m4, ta, ma
  CHECK t1, 128
  li    a0, 50
  vsetvli t1, a0, e16, m4, ta, ma
  CHECK t1, 50
  vsetivli t1, 10, e64, m1, ta, ma
  CHECK t1, 8
  li    a1, 0x11
  li    a0, 100
  vsetvl t1, a0, a1
  CHECK t1, 32
  csrr  a2, mstatus
  srli  a3, a2, 9
  andi  a3, a3, 3
  CHECK a3, 3
  srli  a3, a2, 63
  CHECK a3, 1
  CHECK s2, -1

  # ---------------------------------------------------------------- scalar results
  TEST(3)
  li    a0, 0x123456789
  vmv.s.x v3, a0
  vmv.x.s a1, v3
  CHECK a1, 0x123456789
  vmv.x.s a2, v3
  li    a2, 5
  nop
  nop
  CHECK a2, 5
  vmv.x.s a3, v3
  add   a4, a3, a3
  CHECK a4, 0x2468acf12
  vmv.x.s a5, v3
  vmv.x.s a6, v3
  vmv.x.s a7, v3
  add   a5, a5, a6
  add   a5, a5, a7
  CHECK a5, 0x369d0369b

  # ---------------------------------------------------------------- vector CSRs
  TEST(4)
  csrwi vxrm, 2
  csrr  a0, vxrm
  CHECK a0, 2
  csrr  a0, vlenb
  CHECK a0, 64
  csrr  a0, vl
  CHECK a0, 32
  csrr  a0, vcsr
  CHECK a0, 4
  csrsi vxsat, 1
  csrr  a0, vcsr
  CHECK a0, 5
v1:
  csrw  vl, a0
  CHECK s2, 2
  li    s2, -1

  # ---------------------------------------------------------------- illegal in nk_vseq
  TEST(5)
g1:
  vrgather.vv v1, v2, v3
  CHECK s2, 2
  la    t0, g1
  bne   s3, t0, test_fail
  lw    t1, 0(t0)
  bne   s4, t1, test_fail
  li    s2, -1

  # ---------------------------------------------------------------- vector memory checks
  TEST(6)
  la    a0, buffer
  vsetivli t1, 8, e64, m1, ta, ma
  vle64.v v1, (a0)
  ld    a1, 0(a0)
  sd    a1, 8(a0)
  vse64.v v1, (a0)
  ld    a1, 0(a0)
  fence
  CHECK s2, -1
  # a store right behind a vector load must not hold that load back
  vle64.v v2, (a0)
  sd    a1, 16(a0)
  fence
  CHECK s2, -1
  li    a0, HOLE
l1:
  vle64.v v1, (a0)
  CHECK s2, 5
  li    a0, HOLE
  bne   s4, a0, test_fail
  la    t0, l1
  bne   s3, t0, test_fail
  li    s2, -1
l2:
  vse64.v v1, (a0)
  CHECK s2, 7
  li    s2, -1
  # mtval holds every bit of an address above the 40-bit space
  li    a0, ABOVE_SPACE
  vse64.v v1, (a0)
  CHECK s2, 7
  CHECK s4, ABOVE_SPACE
  li    s2, -1

  # ---------------------------------------------------------------- loads beside a vector store
  # The harness gives a vector store the range of its base to base plus 63
  # and fails any load that is sent across it. The store at window + 3
  # reaches window + 66, so the loads at 0 and 64 straddle its two ends and
  # wait, and those at -8 and 72 are sent while it is pending.
  TEST(7)
  li    t2, CTRL_BASE + CTRL_PASSED
  ld    s5, 0(t2)
  la    a0, window
  addi  a1, a0, 3
  vsetivli t1, 8, e8, m1, ta, ma
  li    t3, 4
1:
  vse8.v v1, (a1)
  ld    a2, 72(a0)
  ld    a3, -8(a0)
  ld    a4, 0(a0)
  ld    a5, 64(a0)
  lw    a6, 68(a0)
  addi  t3, t3, -1
  bnez  t3, 1b
  fence
  ld    s6, 0(t2)
  beq   s5, s6, test_fail
  CHECK s2, -1

  PASS

handler:
  csrr  s2, mcause
  csrr  s3, mepc
  csrr  s4, mtval
  addi  t0, s3, 4
  csrw  mepc, t0
  mret

  .data
  .align 6
buffer:
  .space 64
  .space 64
window:
  .space 128
