/* ==========================================================================
 * lrsc_commit.S : a partition commit between an LR and its SC
 * ========================================================================== */
#include "nk_test.h"

/* Hart 0 reserves a word of tile 6 and waits while the SoC commits a table
   for partition 0, which holds its tile. The commit leaves the bank's
   reservation alone, but it drops an instruction at WB as an interrupt
   would, and the specification does not say whether that ends the core's
   record of the LR. The SC may therefore fail in the core or succeed at the
   bank, and memory must agree with its result. A new LR and SC after the
   commit succeed. The SoC moves mtime to 2^32 before the commit (marker 1)
   and to 2^33 after it (marker 2). The standalone model leaves out the
   run-time writes, so there the waits end after a fixed number of polls. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define CR_MTIME_HI     0x001c
#define WORD            (NK_SMEM_BASE + 6 * NK_SMEM_TILE_SIZE + 0x0300)
#define MTIME           (NK_CTRL_BASE + NK_HR_MTIME_OFFSET)
#define POLLS           400

        NK_CONFIG_RUN 2500, CR_MTIME_HI, 1
        NK_CONFIG_RUN 200, CR_WIN(0, 1) + 8, 1
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x1
        NK_CONFIG_RUN 0, CR_MTIME_HI, 2

/* Waits until mtime reaches \hi x 2^32 or POLLS reads have passed. */
        .macro  WAIT_MARKER hi
        li      t3, POLLS
        li      t4, \hi
1:      ld      t5, 0(s2)
        srli    t5, t5, 32
        bgeu    t5, t4, 2f
        addi    t3, t3, -1
        bnez    t3, 1b
2:
        .endm

        .text
        .globl  main
main:
        li      s1, WORD
        li      s2, MTIME
        sd      zero, 0(s1)
        fence

        /* ------------------------------------------------------------ LR, commit, SC */
        WAIT_MARKER 1
        lr.d    t0, (s1)
        WAIT_MARKER 2
        li      t1, 0x77
        sc.d    t2, t1, (s1)
        ld      t0, 0(s1)
        beqz    t2, 3f
        NK_EXPECT t2, 1, 1
        NK_EXPECT t0, 0, 2
        j       4f
3:      NK_EXPECT t0, 0x77, 3
4:

        /* ------------------------------------------------------------ after the commit */
        lr.d    t0, (s1)
        li      t1, 0x88
        sc.d    t2, t1, (s1)
        NK_EXPECT t2, 0, 4
        ld      t0, 0(s1)
        NK_EXPECT t0, 0x88, 5
        li      a0, 0
        ret
