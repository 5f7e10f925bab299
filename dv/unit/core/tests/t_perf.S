# ============================================================================
# t_perf.S : cycle counts of the pipeline's stated costs, warm cache
# ============================================================================

#include "nk_test.h"

# Run a block twice so that its lines are cached and its branches trained,
# and keep the mcycle difference of the second run in a0.
.macro MEASURE block
  call  \block
  call  \block
.endm

  TEST_START
  la    s0, buffer
  sd    zero, 0(s0)

  # 32 independent ALU instructions: CPI of one
  TEST(1)
  MEASURE b_alu_ind
  CHECK a0, 33

  # 32 dependent ALU instructions through the bypass
  TEST(2)
  MEASURE b_alu_dep
  CHECK a0, 33

  # Local loads are granted in the cycle after their handshake, as by the
  # tile port when the bank is free.

  # local load used by the fourth instruction after it: no stall
  TEST(3)
  MEASURE b_ld4
  CHECK a0, 41

  # local load used by the third instruction after it: one stall cycle
  TEST(13)
  MEASURE b_ld3
  CHECK a0, 41

  # local load used by the next instruction: three stall cycles
  TEST(4)
  MEASURE b_ld1
  CHECK a0, 41

  # trained loop: a taken branch costs one bubble, the mispredicted exit three
  TEST(5)
  MEASURE b_loop
  CHECK a0, 52

  # JAL: one bubble each
  TEST(6)
  MEASURE b_jal
  CHECK a0, 17

  # JALR: predicted not taken, three bubbles each
  TEST(7)
  MEASURE b_jalr
  CHECK a0, 25

  # independent multiplies: one per cycle
  TEST(8)
  MEASURE b_mul
  CHECK a0, 9
  TEST(9)
  MEASURE b_mulw
  CHECK a0, 5

  # a multiply used by the next instruction: two bubbles
  TEST(10)
  MEASURE b_mul_dep
  CHECK a0, 14

  # DIV: 36 cycles in EX, DIVW 20
  TEST(11)
  MEASURE b_div
  CHECK a0, 73
  TEST(12)
  MEASURE b_divw
  CHECK a0, 41

  PASS

  .align 6
b_alu_ind:
  csrr  t5, mcycle
  addi  t1, zero, 1
  addi  t2, zero, 2
  addi  t3, zero, 3
  addi  t4, zero, 4
  addi  t1, zero, 1
  addi  t2, zero, 2
  addi  t3, zero, 3
  addi  t4, zero, 4
  addi  t1, zero, 1
  addi  t2, zero, 2
  addi  t3, zero, 3
  addi  t4, zero, 4
  addi  t1, zero, 1
  addi  t2, zero, 2
  addi  t3, zero, 3
  addi  t4, zero, 4
  addi  t1, zero, 1
  addi  t2, zero, 2
  addi  t3, zero, 3
  addi  t4, zero, 4
  addi  t1, zero, 1
  addi  t2, zero, 2
  addi  t3, zero, 3
  addi  t4, zero, 4
  addi  t1, zero, 1
  addi  t2, zero, 2
  addi  t3, zero, 3
  addi  t4, zero, 4
  addi  t1, zero, 1
  addi  t2, zero, 2
  addi  t3, zero, 3
  addi  t4, zero, 4
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_alu_dep:
  csrr  t5, mcycle
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  addi  t1, t1, 1
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_ld4:
  csrr  t5, mcycle
  ld    t0, 0(s0)
  nop
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  nop
  add   t1, t0, t0
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_ld3:
  csrr  t5, mcycle
  ld    t0, 0(s0)
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  add   t1, t0, t0
  ld    t0, 0(s0)
  nop
  nop
  add   t1, t0, t0
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_ld1:
  csrr  t5, mcycle
  ld    t0, 0(s0)
  add   t1, t0, t0
  ld    t0, 0(s0)
  add   t1, t0, t0
  ld    t0, 0(s0)
  add   t1, t0, t0
  ld    t0, 0(s0)
  add   t1, t0, t0
  ld    t0, 0(s0)
  add   t1, t0, t0
  ld    t0, 0(s0)
  add   t1, t0, t0
  ld    t0, 0(s0)
  add   t1, t0, t0
  ld    t0, 0(s0)
  add   t1, t0, t0
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_loop:
  csrr  t5, mcycle
  li    a2, 16
1:
  addi  a2, a2, -1
  bnez  a2, 1b
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_jal:
  csrr  t5, mcycle
  j     90f
90:
  j     91f
91:
  j     92f
92:
  j     93f
93:
  j     94f
94:
  j     95f
95:
  j     96f
96:
  j     97f
97:
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_jalr:
  csrr  t5, mcycle
  la    t0, 80f
  jr    t0
80:
  la    t0, 81f
  jr    t0
81:
  la    t0, 82f
  jr    t0
82:
  la    t0, 83f
  jr    t0
83:
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_mul:
  li    t1, 0x123456789
  li    t2, -77
  csrr  t5, mcycle
  mul   t3, t1, t2
  mulh  t4, t1, t2
  mulhu a1, t1, t2
  mulhsu a2, t1, t2
  mul   a3, t2, t1
  mulh  a4, t2, t1
  mulhu a5, t2, t1
  mulhsu a6, t2, t1
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_mulw:
  li    t1, 0x123456789
  li    t2, -77
  csrr  t5, mcycle
  mulw  t3, t1, t2
  mulw  t4, t2, t1
  mulw  a1, t1, t1
  mulw  a2, t2, t2
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_mul_dep:
  li    t1, 3
  li    t2, 5
  csrr  t5, mcycle
  mul   t3, t1, t2
  mul   t3, t3, t2
  mul   t3, t3, t2
  mul   t3, t3, t2
  mul   t3, t3, t2
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_div:
  li    t1, 0x123456789
  li    t2, -77
  csrr  t5, mcycle
  div   t3, t1, t2
  remu  t4, t1, t2
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .align 6
b_divw:
  li    t1, 0x123456789
  li    t2, -77
  csrr  t5, mcycle
  divw  t3, t1, t2
  remuw t4, t1, t2
  csrr  t6, mcycle
  sub   a0, t6, t5
  ret

  .data
  .align 6
buffer:
  .space 64
