# ============================================================================
# t_csr.S : machine CSR fields, WARL behaviour and counters
# ============================================================================

#include "nk_test.h"

  TEST_START

  # ---------------------------------------------------------------- identity
  TEST(1)
  csrr  a0, misa
  CHECK a0, 0x8000000000101101
  csrr  a0, mhartid
  CHECK a0, 0
  csrr  a0, mvendorid
  CHECK a0, 0
  csrr  a0, mimpid
  CHECK a0, 0

  # ---------------------------------------------------------------- mstatus
  TEST(2)
  csrr  a0, mstatus
  CHECK a0, 0x0000000200000000
  li    t0, -1
  csrw  mstatus, t0
  csrr  a0, mstatus
  CHECK a0, 0x8000000200221e88
  li    t0, 0x1000
  csrw  mstatus, t0
  csrr  a0, mstatus
  CHECK a0, 0x0000000200000000
  li    t0, 0x0800
  csrw  mstatus, t0
  csrr  a0, mstatus
  CHECK a0, 0x0000000200000000
  li    t0, 0x0200
  csrw  mstatus, t0
  csrr  a0, mstatus
  CHECK a0, 0x0000000200000200
  csrw  mstatus, zero

  # ---------------------------------------------------------------- trap registers
  TEST(3)
  csrr  s0, mtvec
  li    t0, 0x80000003
  csrw  mtvec, t0
  csrr  a0, mtvec
  CHECK a0, 0x80000001
  csrw  mtvec, s0
  li    t0, 0x1234567
  csrw  mepc, t0
  csrr  a0, mepc
  CHECK a0, 0x1234564
  li    t0, 0x800000000000001f
  csrw  mcause, t0
  csrr  a0, mcause
  CHECK a0, 0x800000000000001f
  li    t0, 0x25
  csrw  mcause, t0
  csrr  a0, mcause
  CHECK a0, 5
  li    t0, 0x0123456789abcdef
  csrw  mscratch, t0
  csrrw a0, mscratch, zero
  CHECK a0, 0x0123456789abcdef
  csrr  a0, mscratch
  CHECK a0, 0
  csrw  mtval, t0
  csrr  a0, mtval
  CHECK a0, 0x0123456789abcdef

  # ---------------------------------------------------------------- interrupt enables
  TEST(4)
  li    t0, -1
  csrw  mie, t0
  csrr  a0, mie
  CHECK a0, 0x10888
  csrw  mie, zero
  csrw  mip, t0
  csrr  a0, mip
  CHECK a0, 0x10000
  csrw  mip, zero
  csrr  a0, mip
  CHECK a0, 0

  # ---------------------------------------------------------------- set and clear forms
  TEST(5)
  csrwi mscratch, 0x15
  csrsi mscratch, 0x0a
  csrr  a0, mscratch
  CHECK a0, 0x1f
  csrci mscratch, 0x11
  csrr  a0, mscratch
  CHECK a0, 0x0e
  li    t0, 0x100
  csrrs a0, mscratch, t0
  CHECK a0, 0x0e
  csrrc a0, mscratch, zero
  CHECK a0, 0x10e

  # ---------------------------------------------------------------- counters
  TEST(6)
  csrr  a0, mcycle
  csrr  a1, mcycle
  bgeu  a0, a1, test_fail
  li    t0, 1000
  csrw  mcycle, t0
  csrr  a0, mcycle
  li    t1, 1000
  bltu  a0, t1, test_fail
  li    t1, 1100
  bgeu  a0, t1, test_fail
  csrw  minstret, zero
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  nop
  csrr  a0, minstret
  CHECK a0, 10

  # ---------------------------------------------------------------- PMP WARL
  TEST(7)
  li    t0, 0x9f12
  csrw  pmpcfg0, t0
  csrr  a0, pmpcfg0
  CHECK a0, 0x9f18
  li    t0, -1
  csrw  pmpaddr0, t0
  csrr  a0, pmpaddr0
  CHECK a0, 0x3fffffffff
  csrw  pmpcfg0, zero
  csrr  a0, pmpcfg0
  CHECK a0, 0x9f00
  csrr  a0, pmpaddr0
  CHECK a0, 0x3ffffffffe
  li    t0, 0x1234
  csrw  pmpaddr1, t0
  csrr  a0, pmpaddr1
  CHECK a0, 0
  csrr  a0, pmpcfg2
  CHECK a0, 0
  csrr  a0, pmpaddr15
  CHECK a0, 0

  PASS
