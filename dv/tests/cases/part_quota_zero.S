/* ==========================================================================
 * part_quota_zero.S : commits after an AXI_QUOTA of 0 was written
 * ========================================================================== */
#include "nk_test.h"

/* Tile 6 is alone in partition 2, whose AXI_QUOTA is written 0 before the
   harts start, and so is partition 1's, which holds no tile. A quota of 0
   is stored as 1, so hart 6 boots from DRAM at once. While it runs, the
   quota is written 1 and partition 2 committed, then WEIGHT[0] is changed
   and partition 0 committed. Both commits must complete, and hart 6 checks
   that no store of its loop waited longer than the commit bound of 2,000
   cycles plus 500 cycles for refetching the loop from DRAM after the
   icache_inv pulse. */

#define CR_PART(p)        (0x1100 + 0x100 * (p))
#define CR_ACTIVE(offset) ((offset) + 0x1000)
#define CR_STATUS         0x0004
#define CR_COMMIT_STATUS  0x100c
#define PR_WEIGHT         0x80
#define PR_AXI_QUOTA      0x94

#define HART_P2           6
#define GAP_LIMIT         2500
#define LOOP_END          14000
#define WAIT_LIMIT        24000

/* ------------------------------------------------------------ start-up table */
        NK_CONFIG CR_PART(2) + 0x0, 0
        NK_CONFIG CR_PART(2) + 0x4, 0xfffffff
        NK_CONFIG CR_PART(2) + 0x8, 7
        NK_CONFIG CR_PART(2) + PR_AXI_QUOTA, 0
        NK_CONFIG CR_PART(1) + PR_AXI_QUOTA, 0
        NK_CONFIG NK_CR_TILE_PART, 2 << (2 * HART_P2)
        NK_CONFIG NK_CR_COMMIT, 0x7
        NK_CONFIG NK_CR_FETCH_EN, (1 << 0) | (1 << HART_P2)

/* ------------------------------------------------------------ commits while hart 6 runs */
        NK_CONFIG_RUN 3000, CR_PART(2) + PR_AXI_QUOTA, 1
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x4
        NK_CONFIG_RUN 100, CR_PART(0) + PR_WEIGHT, 3
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x1

/* ------------------------------------------------------------ tables at the end */
        NK_EXPECT_CFG CR_STATUS, 0
        NK_EXPECT_CFG CR_COMMIT_STATUS, (3 << 16) | (0x1 << 4)
        NK_EXPECT_CFG CR_PART(1) + PR_AXI_QUOTA, 1
        NK_EXPECT_CFG CR_ACTIVE(CR_PART(1) + PR_AXI_QUOTA), 1
        NK_EXPECT_CFG CR_PART(2) + PR_AXI_QUOTA, 1
        NK_EXPECT_CFG CR_ACTIVE(CR_PART(2) + PR_AXI_QUOTA), 1
        NK_EXPECT_CFG CR_ACTIVE(CR_PART(0) + PR_WEIGHT), 3

/* Hart 0 clears the verdict word, which tile memory leaves unknown after
   reset, then writes READY beside it. Hart 6 leaves its verdict, its longest
   gap and its loop count there once it has seen READY. */
#define RESULT  0x10000f00
#define PASSED  1
#define READY   0x600df1a6c0ffee88
#define SLOW    2

        .text
        .globl  main
main:
        li      s0, RESULT
        li      s5, READY
        bnez    a0, hart_p2

        /* ------------------------------------------------------------ hart 0 waits for hart 6 */
        sd      zero, 0(s0)
        fence
        sd      s5, 24(s0)
        li      s1, WAIT_LIMIT
1:      ld      t0, 0(s0)
        bnez    t0, 2f
        csrr    t1, mcycle
        bltu    t1, s1, 1b
        NK_FAIL 1
2:      NK_EXPECT t0, PASSED, 2
        li      a0, 0
        ret

        /* ------------------------------------------------------------ hart 6 stores until LOOP_END */
hart_p2:
        li      s1, NK_SMEM_BASE + HART_P2 * NK_SMEM_TILE_SIZE
        li      s2, LOOP_END
        li      s3, 0
        li      s4, 0
        csrr    t0, mcycle
3:      sd      s4, 0(s1)
        csrr    t2, mcycle
        sub     t3, t2, t0
        bgeu    s3, t3, 4f
        mv      s3, t3
4:      mv      t0, t2
        addi    s4, s4, 1
        bltu    t2, s2, 3b

        sd      s3, 8(s0)
        sd      s4, 16(s0)
        li      t0, GAP_LIMIT
        li      t1, PASSED
        bltu    s3, t0, 5f
        li      t1, SLOW
5:      ld      t2, 24(s0)
        bne     t2, s5, 5b
        fence
        sd      t1, 0(s0)
        li      a0, 0
        ret
