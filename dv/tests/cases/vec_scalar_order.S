/* ==========================================================================
 * vec_scalar_order.S : scalar and vector accesses of one hart to one place
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        li      s0, NK_SMEM_BASE + 0x6000
        li      s1, NK_SMEM_BASE + 11 * NK_SMEM_TILE_SIZE + 0x6000
        la      s2, dram_area
        li      s3, 0

        .irp    base, s0, s1, s2
        /* ------------------------------------------------------------ vector store, then scalar load */
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v1
        vadd.vi v1, v1, 5
        vse64.v v1, (\base)
        ld      t0, 24(\base)
        NK_EXPECT t0, 8, 1

        /* ------------------------------------------------------------ scalar store, then vector load */
        li      t1, 0x77
        sd      t1, 40(\base)
        vle64.v v2, (\base)
        vslidedown.vi v3, v2, 5
        vmv.x.s t2, v3
        NK_EXPECT t2, 0x77, 2

        /* ------------------------------------------------------------ vector load, then scalar store */
        vle64.v v4, (\base)
        li      t3, -1
        sd      t3, 0(\base)
        vmv.x.s t4, v4
        NK_EXPECT t4, 5, 3

        /* ------------------------------------------------------------ scalar load beside a vector load */
        addi    t6, \base, 8
        vle32.v v5, (t6)
        ld      t5, 0(\base)
        NK_EXPECT t5, -1, 4

        /* ------------------------------------------------------------ byte stores inside vector words */
        sb      t3, 17(\base)
        vsetivli zero, 16, e8, m1, tu, mu
        addi    t6, \base, 16
        vle8.v  v6, (t6)
        vredsum.vs v7, v6, v0
        vmv.x.s t6, v7
        add     s3, s3, t6
        .endr

        li      a0, 0
        ret

        .data
        .balign 64
dram_area:
        .zero   128
