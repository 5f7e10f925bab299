/* ==========================================================================
 * load_waw.S : a slow load followed by a fast write of the same register
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        la      s0, dram_data
        li      s1, NK_SMEM_BASE + 0x100
        li      s2, NK_SMEM_BASE + 15 * NK_SMEM_TILE_SIZE + 0x100
        li      t0, 0x1111
        sd      t0, 0(s1)
        li      t0, 0x2222
        sd      t0, 0(s2)
        fence

        /* ------------------------------------------------------------ DRAM load, then an immediate */
        ld      a5, 0(s0)
        li      a5, 1
        NK_EXPECT a5, 1, 1

        /* ------------------------------------------------------------ DRAM load, then a local load */
        ld      a5, 8(s0)
        ld      a5, 0(s1)
        NK_EXPECT a5, 0x1111, 2

        /* ------------------------------------------------------------ remote load, then an ALU result */
        ld      a6, 0(s2)
        addi    a6, zero, 3
        NK_EXPECT a6, 3, 3

        /* ------------------------------------------------------------ remote load, then a multiply */
        ld      a7, 0(s2)
        mul     a7, a5, a5
        NK_EXPECT a7, 0x1234321, 4

        /* ------------------------------------------------------------ DRAM load, then an AMO into the same register */
        ld      t1, 16(s0)
        amoadd.d t1, zero, (s1)
        NK_EXPECT t1, 0x1111, 5

        /* ------------------------------------------------------------ vector scalar results */
        vsetivli zero, 4, e64, m1, tu, mu
        vle64.v v1, (s2)
        vmv.x.s t2, v1
        li      t2, 7
        NK_EXPECT t2, 7, 6
        vmv.x.s t3, v1
        ld      t3, 0(s0)
        NK_EXPECT t3, 0xaaaa, 7

        /* ------------------------------------------------------------ a chain of loads into one register */
        ld      t4, 0(s2)
        ld      t4, 0(s0)
        ld      t4, 0(s1)
        ld      t4, 8(s0)
        NK_EXPECT t4, 0xbbbb, 8

        li      a0, 0
        ret

        .data
        .balign 64
dram_data:
        .dword  0xaaaa, 0xbbbb, 0xcccc
