/* ==========================================================================
 * isa_alu.S : RV64I register and immediate arithmetic
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        /* ------------------------------------------------------------ upper immediates */
        lui     t0, 0x80000
        NK_EXPECT t0, 0xffffffff80000000, 1
here:   auipc   t1, 0
        la      t2, here
        sub     t1, t1, t2
        NK_EXPECT t1, 0, 2

        /* ------------------------------------------------------------ register forms */
        li      a0, 0x7fffffffffffffff
        li      a1, 1
        add     a2, a0, a1
        NK_EXPECT a2, 0x8000000000000000, 3
        sub     a3, a1, a0
        NK_EXPECT a3, 0x8000000000000002, 4
        slt     a4, a2, a1
        NK_EXPECT a4, 1, 5
        sltu    a4, a2, a1
        NK_EXPECT a4, 0, 6
        li      a5, -1
        srl     a6, a5, a1
        NK_EXPECT a6, 0x7fffffffffffffff, 7
        sra     a6, a5, a1
        NK_EXPECT a6, -1, 8
        li      a7, 65
        sll     s2, a1, a7
        NK_EXPECT s2, 2, 9
        xor     s3, a0, a5
        or      s4, a2, a1
        and     s5, a0, a2

        /* ------------------------------------------------------------ immediate forms */
        addi    s6, zero, -2048
        NK_EXPECT s6, -2048, 10
        slti    s7, s6, -2047
        sltiu   s8, s6, -1
        xori    s9, a0, -1
        ori     s10, zero, 0x7ff
        andi    s11, a5, 0x555
        slli    t3, a1, 63
        srli    t4, t3, 63
        srai    t5, t3, 63
        NK_EXPECT t5, -1, 11

        /* ------------------------------------------------------------ word forms */
        li      t0, 0x00000000ffffffff
        addiw   t1, t0, 1
        NK_EXPECT t1, 0, 12
        li      t0, 0x000000007fffffff
        addw    t2, t0, a1
        NK_EXPECT t2, 0xffffffff80000000, 13
        subw    t3, zero, t0
        sllw    t4, a1, a7
        NK_EXPECT t4, 2, 14
        srlw    t5, a5, a1
        NK_EXPECT t5, 0x7fffffff, 15
        sraw    t6, t2, a1
        NK_EXPECT t6, 0xffffffffc0000000, 16
        slliw   s2, a1, 31
        NK_EXPECT s2, 0xffffffff80000000, 17
        srliw   s3, s2, 31
        NK_EXPECT s3, 1, 18
        sraiw   s4, s2, 31
        NK_EXPECT s4, -1, 19

        /* ------------------------------------------------------------ x0 as destination */
        addi    zero, zero, 5
        add     zero, a0, a1
        NK_EXPECT zero, 0, 20

        li      a0, 0
        ret
