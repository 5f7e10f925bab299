/* ==========================================================================
 * remote_loads.S : four remote loads outstanding, returning in any order
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        /* ------------------------------------------------------------ one word in each of four tiles */
        li      s0, NK_SMEM_BASE + 15 * NK_SMEM_TILE_SIZE
        li      s1, NK_SMEM_BASE + 1 * NK_SMEM_TILE_SIZE
        li      s2, NK_SMEM_BASE + 10 * NK_SMEM_TILE_SIZE
        li      s3, NK_SMEM_BASE + 4 * NK_SMEM_TILE_SIZE
        li      t0, 0xf0f0
        sd      t0, 8(s0)
        li      t0, 0x0101
        sd      t0, 16(s1)
        li      t0, 0xa0a0
        sd      t0, 24(s2)
        li      t0, 0x4040
        sd      t0, 32(s3)
        fence

        /* ------------------------------------------------------------ far first, near last */
        li      s4, 16
        li      s5, 0
1:      ld      a0, 8(s0)
        ld      a1, 16(s1)
        ld      a2, 24(s2)
        ld      a3, 32(s3)
        add     t1, a0, a1
        add     t2, a2, a3
        add     t3, t1, t2
        add     s5, s5, t3
        addi    s4, s4, -1
        bnez    s4, 1b
        NK_EXPECT s5, 16 * 0x1d2d1, 1

        /* ------------------------------------------------------------ a fifth load and a local one behind them */
        li      s6, NK_SMEM_BASE + 0x40
        sd      s5, 0(s6)
        ld      a0, 8(s0)
        ld      a1, 16(s1)
        ld      a2, 24(s2)
        ld      a3, 32(s3)
        ld      a4, 8(s0)
        ld      a5, 0(s6)
        sub     a5, a5, a4
        NK_EXPECT a5, 16 * 0x1d2d1 - 0xf0f0, 2

        /* ------------------------------------------------------------ stores and loads to one remote word */
        li      t0, 0
        li      t2, 8
2:      sd      t0, 40(s2)
        ld      t1, 40(s2)
        bne     t0, t1, fail
        addi    t0, t0, 1
        bne     t0, t2, 2b

        li      a0, 0
        ret
fail:
        NK_FAIL 3
