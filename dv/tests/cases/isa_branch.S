/* ==========================================================================
 * isa_branch.S : branches, jumps and a misaligned jump target
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        addi    sp, sp, -16
        sd      ra, 0(sp)
        li      s0, 0
        li      a0, -1
        li      a1, 1

        /* ------------------------------------------------------------ taken and not taken */
        beq     a0, a0, 1f
        NK_FAIL 1
1:      bne     a0, a0, 2f
        addi    s0, s0, 1
2:      blt     a0, a1, 3f
        NK_FAIL 2
3:      bltu    a0, a1, 4f
        addi    s0, s0, 1
4:      bge     a1, a0, 5f
        NK_FAIL 3
5:      bgeu    a1, a0, 6f
        addi    s0, s0, 1
6:      NK_EXPECT s0, 3, 4

        /* ------------------------------------------------------------ backward loop */
        li      t0, 10
        li      t1, 0
7:      addi    t1, t1, 3
        addi    t0, t0, -1
        bnez    t0, 7b
        NK_EXPECT t1, 30, 5

        /* ------------------------------------------------------------ calls */
        jal     ra, leaf
        NK_EXPECT a2, 0x55, 6
        la      t2, leaf
        jalr    ra, 0(t2)
        la      t2, leaf + 4
        jalr    ra, -4(t2)

        /* ------------------------------------------------------------ misaligned target */
        la      t0, misaligned_handler
        csrw    mtvec, t0
        la      t3, after_jump
        addi    t4, t3, 2
        jalr    ra, 0(t4)
        NK_FAIL 7
after_jump:
        NK_EXPECT s1, 0, 8

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

leaf:
        li      a2, 0x55
        ret

        .balign 4
misaligned_handler:
        csrr    s1, mcause
        csrr    s2, mtval
        bne     s2, t4, 9f
        la      t0, after_jump
        csrw    mepc, t0
        li      s1, 0
        mret
9:      NK_FAIL 9
