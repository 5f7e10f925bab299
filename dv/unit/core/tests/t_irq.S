# ============================================================================
# t_irq.S : timer, software, external and barrier interrupts, WFI, vectoring
# ============================================================================

#include "nk_test.h"

#define MIE_ALL   0x10888

.macro ARM_TIMER delta
  li    t0, CTRL_BASE + CTRL_MTIME
  ld    t1, 0(t0)
  addi  t1, t1, \delta
  li    t0, CTRL_BASE + CTRL_CMP
  sd    t1, 0(t0)
.endm

.macro WAIT_FLAG
  li    t2, 0
1:
  addi  t2, t2, 1
  beqz  s1, 1b
.endm

  TEST_START
  la    t0, handler
  csrw  mtvec, t0
  li    t0, MIE_ALL
  csrw  mie, t0
  li    s1, 0
  li    s9, 0

  # ---------------------------------------------------------------- timer
  TEST(1)
  csrsi mstatus, 8
  ARM_TIMER 60
  WAIT_FLAG
  CHECK s2, 0x8000000000000007
  li    s1, 0

  # ---------------------------------------------------------------- software
  TEST(2)
  li    t0, CTRL_BASE
  li    t1, 1
  sw    t1, 0(t0)
  WAIT_FLAG
  CHECK s2, 0x8000000000000003
  li    s1, 0

  # ---------------------------------------------------------------- external
  TEST(3)
  li    t0, CTRL_BASE + CTRL_MEIP
  li    t1, 1
  sd    t1, 0(t0)
  WAIT_FLAG
  CHECK s2, 0x800000000000000b
  li    s1, 0

  # ---------------------------------------------------------------- barrier event
  TEST(4)
  li    t0, CTRL_BASE + CTRL_EVENT
  sd    t1, 0(t0)
  WAIT_FLAG
  CHECK s2, 0x8000000000000010
  li    s1, 0

  # ---------------------------------------------------------------- WFI with MIE clear
  TEST(5)
  csrci mstatus, 8
  ARM_TIMER 80
  wfi
  csrr  a0, mip
  andi  a0, a0, 0x80
  CHECK a0, 0x80
  CHECK s1, 0
  csrsi mstatus, 8
  WAIT_FLAG
  CHECK s2, 0x8000000000000007
  li    s1, 0

  # ---------------------------------------------------------------- WFI with MIE set
  TEST(6)
  ARM_TIMER 80
  wfi
after_wfi:
  CHECK s1, 1
  la    t0, after_wfi
  bne   s3, t0, test_fail
  li    s1, 0

  # ---------------------------------------------------------------- vectored
  TEST(7)
  la    t0, vectors
  ori   t0, t0, 1
  csrw  mtvec, t0
  ARM_TIMER 40
  WAIT_FLAG
  CHECK s2, 0x8000000000000007
  CHECK s9, 7
  li    s1, 0
  la    t0, handler
  csrw  mtvec, t0

  # ---------------------------------------------------------------- interrupts under memory traffic
  # The handler re-arms the timer, so interrupts land all through the loop.
  TEST(8)
  li    s10, 1
  li    s0, DRAM_DATA
  li    a0, 0
2:
  slli  t0, a0, 3
  add   t0, t0, s0
  sd    a0, 0(t0)
  addi  a0, a0, 1
  li    t1, 64
  blt   a0, t1, 2b
  ARM_TIMER 30
  li    a2, 0
3:
  li    a0, 0
4:
  slli  t0, a0, 3
  add   t0, t0, s0
  ld    t1, 0(t0)
  addi  t1, t1, 1
  sd    t1, 0(t0)
  addi  a0, a0, 1
  li    t3, 64
  blt   a0, t3, 4b
  addi  a2, a2, 1
  li    t3, 4
  blt   a2, t3, 3b
  li    s10, 0
  li    t0, CTRL_BASE + CTRL_CMP
  li    t1, -1
  sd    t1, 0(t0)
  li    a0, 0
  li    a1, 0
5:
  slli  t0, a0, 3
  add   t0, t0, s0
  ld    t1, 0(t0)
  add   a1, a1, t1
  addi  a0, a0, 1
  li    t3, 64
  blt   a0, t3, 5b
  CHECK a1, 2272
  li    t0, 3
  blt   s11, t0, test_fail

  PASS

# ---------------------------------------------------------------- handlers
# Each source is silenced at its origin; s1 flags the interrupt, s2 holds
# mcause and s3 mepc. With s10 set the timer is re-armed instead.
handler:
  csrr  s2, mcause
  csrr  s3, mepc
  li    t4, 0x8000000000000007
  bne   s2, t4, 1f
  li    t5, CTRL_BASE + CTRL_CMP
  li    t6, -1
  beqz  s10, 6f
  addi  s11, s11, 1
  li    t6, CTRL_BASE + CTRL_MTIME
  ld    t6, 0(t6)
  addi  t6, t6, 37
6:
  sd    t6, 0(t5)
  j     9f
1:
  li    t4, 0x8000000000000003
  bne   s2, t4, 2f
  li    t5, CTRL_BASE
  sw    zero, 0(t5)
  j     9f
2:
  li    t4, 0x800000000000000b
  bne   s2, t4, 3f
  li    t5, CTRL_BASE + CTRL_MEIP
  sd    zero, 0(t5)
  j     9f
3:
  li    t4, 0x8000000000000010
  bne   s2, t4, unexpected_trap
  li    t5, 0x10000
  csrc  mip, t5
9:
  bnez  s10, 8f
  li    s1, 1
8:
  mret

  .align 6
vectors:
  j     unexpected_trap
  j     unexpected_trap
  j     unexpected_trap
  j     unexpected_trap
  j     unexpected_trap
  j     unexpected_trap
  j     unexpected_trap
  j     vec_timer
vec_timer:
  li    s9, 7
  j     handler

