# ============================================================================
# t_pmp.S : PMP checks on U-mode loads, stores and fetches, and lock in M mode
# ============================================================================

#include "nk_test.h"

#define RO_REGION    0x80080000
#define LOCK_REGION  0x800A0000
#define TOR_LOW      0x10020000
#define TOR_HIGH     0x10030000

# Run one U-mode snippet; it ends with ecall, or traps on its access.
.macro USER label, cause
  la    t0, \label
  csrw  mepc, t0
  la    s5, 9f
  mret
9:
  CHECK s2, \cause
  li    s2, -1
.endm

  TEST_START
  la    t0, uhandler
  csrw  mtvec, t0
  li    s2, -1

  # entry 0: tile 0 memory, RWX        entry 2: RO_REGION 4 KiB, R
  # entry 3/4: TOR over TOR_LOW..HIGH  entry 5: LOCK_REGION 4 KiB, R, locked
  li    t0, 0x4003fff
  csrw  pmpaddr0, t0
  li    t0, 0x200201ff
  csrw  pmpaddr2, t0
  li    t0, TOR_LOW >> 2
  csrw  pmpaddr3, t0
  li    t0, TOR_HIGH >> 2
  csrw  pmpaddr4, t0
  li    t0, 0x200281ff
  csrw  pmpaddr5, t0
  li    t0, 0x0000990b0019001f
  csrw  pmpcfg0, t0
  csrr  a0, pmpcfg0
  CHECK a0, 0x0000990b0019001f
  li    t0, 0x1800
  csrc  mstatus, t0

  # ---------------------------------------------------------------- U-mode data
  TEST(1)
  USER  u_load_ro, 8
  TEST(2)
  USER  u_store_ro, 7
  CHECK s4, RO_REGION
  TEST(3)
  USER  u_load_none, 5
  TEST(4)
  USER  u_tor_in, 8
  TEST(5)
  USER  u_tor_out, 7
  CHECK s4, TOR_HIGH
  TEST(6)
  USER  u_amo_ro, 7

  # ---------------------------------------------------------------- U-mode fetch
  TEST(7)
  USER  u_fetch_ro, 1
  CHECK s4, RO_REGION

  # ---------------------------------------------------------------- M mode with MPRV
  TEST(8)
  li    t0, 0x1800
  csrc  mstatus, t0
  li    t0, 0x20000
  csrs  mstatus, t0
  li    t1, RO_REGION
  la    s5, 1f
  sd    zero, 0(t1)
1:
  CHECK s2, 7
  li    s2, -1
  li    t0, 0x20000
  csrc  mstatus, t0
  sd    zero, 0(t1)
  CHECK s2, -1

  # ---------------------------------------------------------------- locked entry binds M mode
  TEST(9)
  li    t1, LOCK_REGION
  ld    a0, 0(t1)
  CHECK s2, -1
  la    s5, 2f
  sd    zero, 0(t1)
2:
  CHECK s2, 7
  li    s2, -1
  li    t0, 0x123
  csrw  pmpaddr5, t0
  csrr  a0, pmpaddr5
  CHECK a0, 0x200281ff

  PASS

# ---------------------------------------------------------------- user snippets
u_load_ro:
  li    t1, RO_REGION
  ld    a0, 0(t1)
  ecall
u_store_ro:
  li    t1, RO_REGION
  sd    a0, 0(t1)
  ecall
u_load_none:
  li    t1, RO_REGION + 0x1000
  ld    a0, 0(t1)
  ecall
u_tor_in:
  li    t1, TOR_LOW
  sd    a0, 0(t1)
  li    t1, TOR_HIGH - 8
  ld    a0, 0(t1)
  ecall
u_tor_out:
  li    t1, TOR_HIGH
  sd    a0, 0(t1)
  ecall
u_amo_ro:
  li    t1, TILE1_BASE
  amoadd.d a0, a0, (t1)
  li    t1, RO_REGION
  amoadd.d a0, a0, (t1)
  ecall
u_fetch_ro:
  li    t1, RO_REGION
  jr    t1

# Every trap returns to M mode at s5 with cause in s2 and mtval in s4.
uhandler:
  csrr  s2, mcause
  csrr  s3, mepc
  csrr  s4, mtval
  li    t0, 0x1800
  csrs  mstatus, t0
  csrw  mepc, s5
  li    t0, 0x20000
  csrc  mstatus, t0
  mret
