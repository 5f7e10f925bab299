/* ==========================================================================
 * dram_block.S : reads and writes to one DRAM block back to back
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        la      s0, block
        li      t0, 0x0101010101010101

        /* ------------------------------------------------------------ write then read each word */
        li      t1, 0
        li      t2, 8
1:      mul     t3, t0, t1
        slli    t4, t1, 3
        add     t4, t4, s0
        sd      t3, 0(t4)
        ld      t5, 0(t4)
        bne     t3, t5, fail
        addi    t1, t1, 1
        bne     t1, t2, 1b

        /* ------------------------------------------------------------ partial writes inside one word */
        sb      zero, 1(s0)
        sh      t0, 10(s0)
        sw      t0, 20(s0)
        ld      a0, 0(s0)
        ld      a1, 8(s0)
        ld      a2, 16(s0)
        NK_EXPECT a0, 0, 1
        NK_EXPECT a1, 0x0101010101010101, 2
        NK_EXPECT a2, 0x0101010102020202, 3

        /* ------------------------------------------------------------ both halves of the block */
        sd      t0, 0(s0)
        sd      t0, 56(s0)
        ld      a3, 32(s0)
        ld      a4, 56(s0)
        lbu     a5, 63(s0)
        NK_EXPECT a4, 0x0101010101010101, 4
        NK_EXPECT a5, 1, 5

        /* ------------------------------------------------------------ neighbour blocks */
        sd      a3, 64(s0)
        sd      a3, -8(s0)
        ld      a6, 64(s0)
        ld      a7, -8(s0)
        bne     a6, a7, fail

        fence
        li      a0, 0
        ret
fail:
        NK_FAIL 9

        .data
        .balign 64
        .dword  0
        .balign 64
block:  .zero   128
