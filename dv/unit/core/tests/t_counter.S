# ============================================================================
# t_counter.S : user counters cycle and instret, and mcounteren
# ============================================================================

#include "nk_test.h"

# Encodings that an illegal-instruction trap leaves in mtval
#define CSRR_A0_CYCLE    0xc0002573
#define CSRR_A1_INSTRET  0xc02025f3
#define CSRR_A0_TIME     0xc0102573
#define CSRW_CYCLE_T0    0xc0029073
#define CSRR_A0_MCNTEN   0x30602573

# Run one U-mode snippet; it ends with ecall, or traps on its access.
.macro USER label
  la    t0, \label
  csrw  mepc, t0
  la    s5, 9f
  mret
9:
.endm

# Expect the last trap to have this cause and mtval.
.macro EXPECT cause, tval
  CHECK s2, \cause
  CHECK s4, \tval
  li    s2, -1
.endm

  TEST_START
  la    t0, handler
  csrw  mtvec, t0
  la    s5, test_fail
  li    s2, -1

  # entry 0: tile 0 memory, RWX, for the U-mode snippets
  li    t0, 0x4003fff
  csrw  pmpaddr0, t0
  li    t0, 0x1f
  csrw  pmpcfg0, t0
  li    t0, 0x1800
  csrc  mstatus, t0

  # ---------------------------------------------------------------- M mode ignores mcounteren
  TEST(1)
  csrw  mcounteren, zero
  csrr  s6, mcycle
  csrr  a0, cycle
  csrr  s7, mcycle
  CHECK s2, -1
  bgeu  s6, a0, test_fail
  bgeu  a0, s7, test_fail
  csrw  minstret, zero
  nop
  nop
  nop
  nop
  nop
  csrr  a1, instret
  CHECK s2, -1
  CHECK a1, 5

  # ---------------------------------------------------------------- writable mcounteren bits
  TEST(2)
  li    t0, -1
  csrw  mcounteren, t0
  csrr  t1, mcounteren
  CHECK t1, 5
  csrw  mcounteren, zero
  csrr  t1, mcounteren
  CHECK t1, 0
  li    t0, 0xfa
  csrs  mcounteren, t0
  csrr  t1, mcounteren
  CHECK t1, 0

  # ---------------------------------------------------------------- U-mode reads with both bits set
  TEST(3)
  li    t0, 5
  csrw  mcounteren, t0
  la    t0, u_both
  csrw  mepc, t0
  la    s5, 1f
  csrw  minstret, zero
  csrr  s6, mcycle
  mret
1:
  csrr  s7, mcycle
  EXPECT 8, 0
  bgeu  s6, a0, test_fail
  bgeu  a0, a2, test_fail
  bgeu  a2, s7, test_fail
  CHECK a1, 2

  # ---------------------------------------------------------------- each bit gates its own counter
  TEST(4)
  csrwi mcounteren, 1
  USER  u_cycle
  EXPECT 8, 0
  USER  u_instret
  EXPECT 2, CSRR_A1_INSTRET
  csrwi mcounteren, 4
  USER  u_cycle
  EXPECT 2, CSRR_A0_CYCLE
  USER  u_instret
  EXPECT 8, 0
  csrwi mcounteren, 0
  USER  u_cycle
  EXPECT 2, CSRR_A0_CYCLE
  USER  u_instret
  EXPECT 2, CSRR_A1_INSTRET

  # ---------------------------------------------------------------- accesses that stay illegal
  TEST(5)
  li    t0, 5
  csrw  mcounteren, t0
  USER  u_mcounteren
  EXPECT 2, CSRR_A0_MCNTEN
  la    s5, 2f
  csrr  a0, time
2:
  EXPECT 2, CSRR_A0_TIME
  la    s5, 3f
  csrw  cycle, t0
3:
  EXPECT 2, CSRW_CYCLE_T0
  csrw  mcounteren, zero

  PASS

# ---------------------------------------------------------------- user snippets
u_both:
  csrr  a1, instret
  csrr  a0, cycle
  csrr  a2, cycle
  ecall
u_cycle:
  csrr  a0, cycle
  ecall
u_instret:
  csrr  a1, instret
  ecall
u_mcounteren:
  csrr  a0, mcounteren
  ecall

# Every trap returns to M mode at s5 with cause in s2 and mtval in s4.
handler:
  csrr  s2, mcause
  csrr  s4, mtval
  li    t0, 0x1800
  csrs  mstatus, t0
  csrw  mepc, s5
  mret
