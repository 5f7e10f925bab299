/* ============================================================================
 * nk_test.h : start, check and end macros of the core test programs
 * ========================================================================== */

#define CTRL_BASE    0x02000000
#define CTRL_MTIME   0xBFF8
#define CTRL_CMP     0x4000
#define CTRL_MEIP    0xF000
#define CTRL_EVENT   0xF008
#define CTRL_PASSED  0xF010
#define TILE1_BASE   0x10020000
#define DRAM_DATA    0x80080000
#define BUS_ERROR    0xF000000000

/* gp holds the number of the check in progress; a failure reports it. */
#define TEST(n)      li gp, n

.macro TEST_START
  .section .text.init
  .globl _start
_start:
  la    sp, _stack_top
  la    t0, unexpected_trap
  csrw  mtvec, t0
  li    gp, 0
  j     test_body

unexpected_trap:
  li    gp, 0x7ff
  j     test_fail

test_fail:
  slli  t5, gp, 1
  ori   t5, t5, 1
  la    t4, tohost
  sd    t5, 0(t4)
1:
  j     1b

test_pass:
  li    t5, 1
  la    t4, tohost
  sd    t5, 0(t4)
1:
  j     1b

test_body:
.endm

/* Compare a register with a constant and fail with the current check. */
.macro CHECK reg, value
  li    t6, \value
  bne   \reg, t6, test_fail
.endm

.macro PASS
  j     test_pass
.endm
