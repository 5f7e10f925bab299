/* ==========================================================================
 * trap_misaligned.S : misaligned loads, stores and atomics trap
 * ========================================================================== */
#include "nk_test.h"

        .macro  CHECK cause, tval_reg, code
        NK_EXPECT s10, \cause, \code
        bne     s11, \tval_reg, 1f
        j       2f
1:      NK_FAIL \code + 100
2:
        .endm

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        la      s0, buffer

        /* ------------------------------------------------------------ misaligned data */
        addi    t1, s0, 2
        lw      t2, 0(t1)
        CHECK   4, t1, 8
        addi    t1, s0, 4
        sd      t2, 0(t1)
        CHECK   6, t1, 9
        addi    t1, s0, 1
        lh      t2, 0(t1)
        CHECK   4, t1, 10
        addi    t1, s0, 7
        sh      t2, 0(t1)
        CHECK   6, t1, 11

        /* ------------------------------------------------------------ misaligned atomics */
        li      s1, NK_SMEM_BASE + 0x104
        amoadd.d t2, t3, (s1)
        CHECK   6, s1, 12
        addi    s1, s1, -2
        lr.w    t2, (s1)
        CHECK   4, s1, 13
        sc.w    t2, t3, (s1)
        CHECK   6, s1, 14

        li      a0, 0
        ret

        .balign 4
handler:
        csrr    s10, mcause
        csrr    s11, mtval
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret

        .data
        .balign 64
buffer: .zero   64
