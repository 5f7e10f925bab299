/* ==========================================================================
 * isa_muldiv.S : multiply and divide, including the defined corner cases
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        li      a0, 0x8000000000000000
        li      a1, -1
        li      a2, 0x123456789abcdef1
        li      a3, 0xfedcba9876543211

        /* ------------------------------------------------------------ multiply */
        mul     t0, a2, a3
        mulh    t1, a2, a3
        mulhu   t2, a2, a3
        mulhsu  t3, a3, a2
        mulh    t4, a0, a0
        NK_EXPECT t4, 0x4000000000000000, 1
        mulhu   t5, a1, a1
        NK_EXPECT t5, 0xfffffffffffffffe, 2
        mulw    t6, a2, a3

        /* ------------------------------------------------------------ divide */
        div     s0, a2, a3
        divu    s1, a3, a2
        rem     s2, a3, a2
        remu    s3, a2, a3
        div     s4, a0, a1
        NK_EXPECT s4, 0x8000000000000000, 3
        rem     s5, a0, a1
        NK_EXPECT s5, 0, 4
        div     s6, a2, zero
        NK_EXPECT s6, -1, 5
        divu    s7, a2, zero
        NK_EXPECT s7, -1, 6
        rem     s8, a2, zero
        NK_EXPECT s8, 0x123456789abcdef1, 7
        remu    s9, a3, zero
        NK_EXPECT s9, 0xfedcba9876543211, 8

        /* ------------------------------------------------------------ word divide */
        li      a4, 0xffffffff80000000
        divw    s10, a4, a1
        NK_EXPECT s10, 0xffffffff80000000, 9
        remw    s11, a4, a1
        NK_EXPECT s11, 0, 10
        divuw   t0, a2, a3
        remuw   t1, a2, a3
        divw    t2, a2, zero
        NK_EXPECT t2, -1, 11
        remw    t3, a2, zero
        NK_EXPECT t3, 0xffffffff9abcdef1, 12
        li      t4, -7
        li      t5, 2
        div     t6, t4, t5
        NK_EXPECT t6, -3, 13
        rem     t6, t4, t5
        NK_EXPECT t6, -1, 14

        /* ------------------------------------------------------------ dependent chain */
        li      t0, 3
        mul     t0, t0, t0
        mul     t0, t0, t0
        mul     t0, t0, t0
        NK_EXPECT t0, 6561, 15
        divu    t0, t0, t5
        divu    t0, t0, t5
        NK_EXPECT t0, 1640, 16

        li      a0, 0
        ret
