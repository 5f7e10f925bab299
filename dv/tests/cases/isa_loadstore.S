/* ==========================================================================
 * isa_loadstore.S : loads and stores of every size in DRAM
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        la      s0, buffer
        li      t0, 0x8081828384858687

        /* ------------------------------------------------------------ stores */
        sd      t0, 0(s0)
        sw      t0, 8(s0)
        sh      t0, 12(s0)
        sb      t0, 14(s0)
        sb      zero, 15(s0)

        /* ------------------------------------------------------------ sign and zero extension */
        lb      a0, 0(s0)
        NK_EXPECT a0, 0xffffffffffffff87, 1
        lbu     a1, 0(s0)
        NK_EXPECT a1, 0x87, 2
        lh      a2, 6(s0)
        NK_EXPECT a2, 0xffffffffffff8081, 3
        lhu     a3, 6(s0)
        NK_EXPECT a3, 0x8081, 4
        lw      a4, 4(s0)
        NK_EXPECT a4, 0xffffffff80818283, 5
        lwu     a5, 4(s0)
        NK_EXPECT a5, 0x80818283, 6
        ld      a6, 8(s0)
        NK_EXPECT a6, 0x0087868784858687, 7

        /* ------------------------------------------------------------ negative offsets */
        addi    s1, s0, 64
        sd      t0, -8(s1)
        ld      a7, 56(s0)
        NK_EXPECT a7, 0x8081828384858687, 8

        /* ------------------------------------------------------------ back-to-back on one word */
        li      t1, 0x1122334455667788
        sd      t1, 16(s0)
        sb      zero, 16(s0)
        ld      t2, 16(s0)
        NK_EXPECT t2, 0x1122334455667700, 9
        sh      t0, 18(s0)
        lw      t3, 16(s0)
        NK_EXPECT t3, 0xffffffff86877700, 10

        li      a0, 0
        ret

        .data
        .balign 64
buffer: .zero   128
