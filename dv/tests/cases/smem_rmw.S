/* ==========================================================================
 * smem_rmw.S : read-modify-write hazards on one tile memory word
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        li      s0, NK_SMEM_BASE + 0x3000
        li      s1, NK_SMEM_BASE + 7 * NK_SMEM_TILE_SIZE + 0x3000
        li      t5, 0x1122334455667788

        .irp    base, s0, s1
        /* ------------------------------------------------------------ narrow store, then load */
        sd      t5, 0(\base)
        sw      zero, 0(\base)
        ld      a0, 0(\base)
        NK_EXPECT a0, 0x1122334400000000, 1

        /* ------------------------------------------------------------ narrow store, then whole store */
        sb      t5, 3(\base)
        sd      t5, 0(\base)
        ld      a1, 0(\base)
        NK_EXPECT a1, 0x1122334455667788, 2

        /* ------------------------------------------------------------ AMO, then whole store and load */
        li      t1, 1
        amoadd.d a2, t1, (\base)
        sd      zero, 0(\base)
        ld      a3, 0(\base)
        NK_EXPECT a3, 0, 3

        /* ------------------------------------------------------------ four narrow stores back to back */
        sb      t5, 0(\base)
        sh      t5, 2(\base)
        sb      t1, 1(\base)
        sw      t5, 4(\base)
        ld      a4, 0(\base)
        NK_EXPECT a4, 0x5566778877880188, 4

        /* ------------------------------------------------------------ SC after a narrow store of its word */
        lr.d    a5, (\base)
        sh      zero, 6(\base)
        sc.d    a6, t5, (\base)
        NK_EXPECT a6, 1, 5
        ld      a7, 0(\base)
        NK_EXPECT a7, 0x0000778877880188, 6
        .endr

        li      a0, 0
        ret
