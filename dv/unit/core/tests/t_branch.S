# ============================================================================
# t_branch.S : conditional branches, jumps, links and trained loops
# ============================================================================

#include "nk_test.h"

  TEST_START

  # ---------------------------------------------------------------- conditions
  # Each taken branch skips an instruction that would spoil a2.
  TEST(1)
  li    a0, -5
  li    a1, 3
  li    a2, 0
  beq   a0, a0, 1f
  ori   a2, a2, 1
1:
  bne   a0, a1, 1f
  ori   a2, a2, 2
1:
  blt   a0, a1, 1f
  ori   a2, a2, 4
1:
  bge   a1, a0, 1f
  ori   a2, a2, 8
1:
  bltu  a1, a0, 1f
  ori   a2, a2, 16
1:
  bgeu  a0, a1, 1f
  ori   a2, a2, 32
1:
  CHECK a2, 0

  # Not taken: each branch falls through and sets one bit.
  TEST(2)
  li    a2, 0
  beq   a0, a1, test_fail
  ori   a2, a2, 1
  bne   a0, a0, test_fail
  ori   a2, a2, 2
  blt   a1, a0, test_fail
  ori   a2, a2, 4
  bge   a0, a1, test_fail
  ori   a2, a2, 8
  bltu  a0, a1, test_fail
  ori   a2, a2, 16
  bgeu  a1, a0, test_fail
  ori   a2, a2, 32
  CHECK a2, 63

  # ---------------------------------------------------------------- jumps and links
  TEST(3)
  jal   ra, 1f
2:
  j     3f
1:
  la    t0, 2b
  bne   ra, t0, test_fail
  jalr  a3, 0(ra)
3:
  la    t0, 2b
  bne   ra, t0, test_fail
  la    t1, 4f
  jalr  a4, 1(t1)
  j     test_fail
4:
  la    t0, 4b
  addi  t0, t0, -4
  bne   a4, t0, test_fail

  # jalr reading a register written just before it
  TEST(4)
  la    t1, 5f
  addi  t1, t1, 0
  jalr  zero, 0(t1)
  j     test_fail
5:
  li    t2, 7
  la    t1, 6f
  jalr  zero, 0(t1)
6:
  CHECK t2, 7

  # ---------------------------------------------------------------- calls
  TEST(5)
  li    a0, 10
  call  fib
  CHECK a0, 55

  # ---------------------------------------------------------------- trained loops
  TEST(6)
  li    a0, 0
  li    a1, 0
7:
  andi  t0, a0, 3
  bnez  t0, 8f
  addi  a1, a1, 1
8:
  addi  a0, a0, 1
  li    t1, 200
  blt   a0, t1, 7b
  CHECK a1, 50

  TEST(7)
  li    a0, 0
  li    a2, 0
9:
  li    a1, 0
10:
  add   a2, a2, a1
  addi  a1, a1, 1
  slti  t0, a1, 5
  bnez  t0, 10b
  addi  a0, a0, 1
  slti  t0, a0, 30
  bnez  t0, 9b
  CHECK a2, 300

  PASS

# Recursive Fibonacci, a0 in and out.
fib:
  li    t0, 2
  blt   a0, t0, 11f
  addi  sp, sp, -32
  sd    ra, 0(sp)
  sd    s0, 8(sp)
  sd    s1, 16(sp)
  mv    s0, a0
  addi  a0, a0, -1
  call  fib
  mv    s1, a0
  addi  a0, s0, -2
  call  fib
  add   a0, a0, s1
  ld    ra, 0(sp)
  ld    s0, 8(sp)
  ld    s1, 16(sp)
  addi  sp, sp, 32
11:
  ret
