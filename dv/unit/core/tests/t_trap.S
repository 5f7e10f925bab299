# ============================================================================
# t_trap.S : exceptions, their causes, mepc and mtval, and U-mode entry
# ============================================================================

#include "nk_test.h"

#define HOLE   0x04000000
#define ABOVE  0x10000000000

# Expect the last trap to have this cause, mepc and mtval.
.macro EXPECT cause, epc, tval
  li    t6, \cause
  bne   s2, t6, test_fail
  li    t6, \tval
  bne   s4, t6, test_fail
  la    t6, \epc
  bne   s3, t6, test_fail
  li    s2, -1
.endm

.macro EXPECT_REG cause, epc, tval
  li    t6, \cause
  bne   s2, t6, test_fail
  bne   s4, \tval, test_fail
  bne   s3, \epc, test_fail
  li    s2, -1
.endm

  TEST_START
  la    t0, handler
  csrw  mtvec, t0
  li    s5, 0

  # ---------------------------------------------------------------- illegal instructions
  TEST(1)
i1:
  .word 0x00000000
  EXPECT 2, i1, 0
i2:
  .word 0xffffffff
  EXPECT 2, i2, 0xffffffff
i3:
  csrr  a0, 0x7c0
  EXPECT 2, i3, 0x7c002573
i4:
  csrw  mhartid, a0
  EXPECT 2, i4, 0xf1451073
i5:
  .word 0x10200073
  EXPECT 2, i5, 0x10200073

  # ---------------------------------------------------------------- ecall and ebreak
  TEST(2)
e1:
  ecall
  EXPECT 11, e1, 0
e2:
  ebreak
  la    t0, e2
  EXPECT_REG 3, t0, t0

  # ---------------------------------------------------------------- misaligned data
  TEST(3)
  la    s0, buffer
  addi  a1, s0, 1
m1:
  ld    a0, 1(s0)
  la    t0, m1
  EXPECT_REG 4, t0, a1
  addi  a1, s0, 2
m2:
  sw    a0, 2(s0)
  la    t0, m2
  EXPECT_REG 6, t0, a1
  addi  a1, s0, 3
m3:
  lh    a0, 3(s0)
  la    t0, m3
  EXPECT_REG 4, t0, a1
  addi  a1, s0, 2
m4:
  amoadd.w a0, a0, (a1)
  la    t0, m4
  EXPECT_REG 6, t0, a1
  addi  a1, s0, 4
m5:
  lr.d  a0, (a1)
  la    t0, m5
  EXPECT_REG 4, t0, a1

  # ---------------------------------------------------------------- access faults on data
  TEST(4)
  li    a1, HOLE
a1f:
  ld    a0, 0(a1)
  la    t0, a1f
  EXPECT_REG 5, t0, a1
a2f:
  sd    a0, 8(a1)
  la    t0, a2f
  addi  a2, a1, 8
  EXPECT_REG 7, t0, a2
  li    a1, DRAM_DATA
a3f:
  amoswap.d a0, a0, (a1)
  la    t0, a3f
  EXPECT_REG 7, t0, a1
  li    a1, ABOVE
a4f:
  lw    a0, 0(a1)
  la    t0, a4f
  EXPECT_REG 5, t0, a1
  li    a1, CTRL_BASE
a5f:
  lr.w  a0, (a1)
  la    t0, a5f
  EXPECT_REG 5, t0, a1

  # ---------------------------------------------------------------- instruction fetch faults
  TEST(5)
  la    s5, f1r
  li    a1, HOLE
  jr    a1
f1r:
  EXPECT_REG 1, a1, a1
  la    s5, f2r
  li    a1, ABOVE
  jr    a1
f2r:
  EXPECT_REG 1, a1, a1
  la    s5, f3r
  li    a1, CTRL_BASE
  jr    a1
f3r:
  EXPECT_REG 1, a1, a1
  la    s5, f4r
  li    a1, BUS_ERROR
  jr    a1
f4r:
  EXPECT_REG 1, a1, a1

  # ---------------------------------------------------------------- misaligned targets
  TEST(6)
  la    a1, j1
  addi  a1, a1, 6
j1:
  .word 0x00000363
  la    t0, j1
  EXPECT_REG 0, t0, a1
  .word 0x00001363
  la    a1, j2
  addi  a1, a1, 6
j2:
  .word 0x0060006f
  la    t0, j2
  EXPECT_REG 0, t0, a1
  la    a1, buffer
  addi  a1, a1, 2
j3:
  jalr  ra, 0(a1)
  la    t0, j3
  EXPECT_REG 0, t0, a1

  # ---------------------------------------------------------------- U mode
  TEST(7)
  li    t0, -1
  csrw  pmpaddr0, t0
  li    t0, 0x1f
  csrw  pmpcfg0, t0
  la    t0, uhandler
  csrw  mtvec, t0
  li    t0, 0x1800
  csrc  mstatus, t0
  la    t0, user1
  csrw  mepc, t0
  la    s5, u1r
  mret
u1r:
  la    t0, user1
  li    t1, 0x30002573
  EXPECT_REG 2, t0, t1

  TEST(8)
  la    t0, user2
  csrw  mepc, t0
  la    s5, u2r
  mret
u2r:
  la    t0, user2
  addi  t0, t0, 8
  EXPECT_REG 8, t0, zero

  TEST(9)
  li    t0, 0x200000
  csrs  mstatus, t0
  la    t0, user3
  csrw  mepc, t0
  la    s5, u3r
  mret
u3r:
  la    t0, user3
  li    t1, 0x10500073
  EXPECT_REG 2, t0, t1
  li    t0, 0x200000
  csrc  mstatus, t0

  TEST(10)
  la    t0, user4
  csrw  mepc, t0
  la    s5, u4r
  mret
u4r:
  la    t0, user4
  li    t1, 0x30200073
  EXPECT_REG 2, t0, t1

  PASS

# ---------------------------------------------------------------- user code
user1:
  csrr  a0, mstatus
  j     test_fail
user2:
  li    a0, 5
  addi  a0, a0, 1
  ecall
  j     test_fail
user3:
  wfi
  j     test_fail
user4:
  mret
  j     test_fail

# ---------------------------------------------------------------- handlers
# Resume at s5 when it is set, else after the faulting instruction.
handler:
  csrr  s2, mcause
  csrr  s3, mepc
  csrr  s4, mtval
  addi  t0, s3, 4
  beqz  s5, 1f
  mv    t0, s5
  li    s5, 0
1:
  csrw  mepc, t0
  mret

# Traps from U mode go back to M mode at s5.
uhandler:
  csrr  s2, mcause
  csrr  s3, mepc
  csrr  s4, mtval
  li    t0, 0x1800
  csrs  mstatus, t0
  csrw  mepc, s5
  li    s5, 0
  mret

  .data
  .align 6
buffer:
  .space 64
