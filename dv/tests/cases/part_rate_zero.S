/* ==========================================================================
 * part_rate_zero.S : commits after an enabled regulator rate of 0
 * ========================================================================== */
#include "nk_test.h"

/* Tile 12 is alone in partition 3, whose NI and tile-port buckets are
   enabled with a rate of 0 and a burst of 0 before the harts start, and so
   are partition 1's, which holds no tile. An enabled rate of 0 is stored as
   1/256, so hart 12 boots from DRAM, slowly, at once. While it runs, both
   rates are raised to one per cycle and partition 3 committed, then
   WEIGHT[0] is changed and partition 0 committed. Both commits must
   complete and hart 12 must run to its end. */

#define CR_PART(p)        (0x1100 + 0x100 * (p))
#define CR_ACTIVE(offset) ((offset) + 0x1000)
#define CR_STATUS         0x0004
#define CR_COMMIT_STATUS  0x100c
#define PR_WEIGHT         0x80
#define PR_MESH_RATE      0x84
#define PR_MESH_BURST     0x88
#define PR_PORT_RATE      0x8c
#define PR_PORT_BURST     0x90

#define HART_P3           12
#define RATE_ON           0x80000000
#define RATE_SLOWEST      0x80000001
#define RATE_FULL         0x80000100
#define WAIT_LIMIT        40000

/* ------------------------------------------------------------ start-up table */
        NK_CONFIG CR_PART(3) + 0x0, 0
        NK_CONFIG CR_PART(3) + 0x4, 0xfffffff
        NK_CONFIG CR_PART(3) + 0x8, 7
        .irp    p, 1, 3
        NK_CONFIG CR_PART(\p) + PR_MESH_RATE, RATE_ON
        NK_CONFIG CR_PART(\p) + PR_MESH_BURST, 0
        NK_CONFIG CR_PART(\p) + PR_PORT_RATE, RATE_ON
        NK_CONFIG CR_PART(\p) + PR_PORT_BURST, 0
        .endr
        NK_CONFIG NK_CR_TILE_PART, 3 << (2 * HART_P3)
        NK_CONFIG NK_CR_COMMIT, 0xb
        NK_CONFIG NK_CR_FETCH_EN, (1 << 0) | (1 << HART_P3)

/* ------------------------------------------------------------ commits while hart 12 runs */
        NK_CONFIG_RUN 3000, CR_PART(3) + PR_MESH_RATE, RATE_FULL
        NK_CONFIG_RUN 0, CR_PART(3) + PR_PORT_RATE, RATE_FULL
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x8
        NK_CONFIG_RUN 100, CR_PART(0) + PR_WEIGHT, 3
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x1

/* ------------------------------------------------------------ tables at the end */
        NK_EXPECT_CFG CR_STATUS, 0
        NK_EXPECT_CFG CR_COMMIT_STATUS, (3 << 16) | (0x1 << 4)
        NK_EXPECT_CFG CR_PART(1) + PR_MESH_RATE, RATE_SLOWEST
        NK_EXPECT_CFG CR_ACTIVE(CR_PART(1) + PR_MESH_RATE), RATE_SLOWEST
        NK_EXPECT_CFG CR_PART(1) + PR_PORT_RATE, RATE_SLOWEST
        NK_EXPECT_CFG CR_ACTIVE(CR_PART(1) + PR_PORT_RATE), RATE_SLOWEST
        NK_EXPECT_CFG CR_ACTIVE(CR_PART(3) + PR_MESH_RATE), RATE_FULL
        NK_EXPECT_CFG CR_ACTIVE(CR_PART(3) + PR_PORT_RATE), RATE_FULL
        NK_EXPECT_CFG CR_ACTIVE(CR_PART(0) + PR_WEIGHT), 3

/* Hart 0 clears the verdict word, which tile memory leaves unknown after
   reset, then writes READY beside it. Hart 12 leaves its verdict and a word
   it stored in its own tile there once it has seen READY. */
#define RESULT  0x10000f00
#define PASSED  1
#define READY   0x600df1a6c0ffee88

        .text
        .globl  main
main:
        li      s0, RESULT
        li      s5, READY
        bnez    a0, hart_p3

        /* ------------------------------------------------------------ hart 0 waits for hart 12 */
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

        /* ------------------------------------------------------------ hart 12 writes its own tile and ends */
hart_p3:
        li      s1, NK_SMEM_BASE + HART_P3 * NK_SMEM_TILE_SIZE
        li      t0, 0x600df1a6c0ffee12
        sd      t0, 0(s1)
        ld      t1, 0(s1)
        NK_EXPECT t1, 0x600df1a6c0ffee12, 3
        sd      t1, 8(s0)
        li      t1, PASSED
5:      ld      t2, 24(s0)
        bne     t2, s5, 5b
        fence
        sd      t1, 0(s0)
        li      a0, 0
        ret
