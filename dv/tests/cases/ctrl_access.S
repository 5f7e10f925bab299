/* ==========================================================================
 * ctrl_access.S : access rules of the hart-visible registers
 * ========================================================================== */
#include "nk_test.h"

        NK_CONFIG 0x0028, 0x1

#define CTRL NK_CTRL_BASE

        .text
        .globl  main
main:
        li      s0, CTRL

        /* ------------------------------------------------------------ allowed accesses */
        li      t0, 0x4000
        add     s1, s0, t0
        li      t1, 0x0123456789abcdef
        sd      t1, 0(s1)
        ld      t2, 0(s1)
        NK_EXPECT t2, 0x0123456789abcdef, 1
        lw      t3, 4(s1)
        NK_EXPECT t3, 0x01234567, 2
        sw      zero, 0(s1)
        ld      t2, 0(s1)
        NK_EXPECT t2, 0x0123456700000000, 3
        li      t1, -1
        sd      t1, 0(s1)
        sw      zero, 0(s0)
        lw      t4, 0(s0)
        NK_EXPECT t4, 0, 4

        /* ------------------------------------------------------------ refused accesses read zero, no trap */
        ld      t2, 8(s1)
        NK_EXPECT t2, 0, 5
        lh      t2, 0(s1)
        NK_EXPECT t2, 0, 6
        ld      t2, 0(s0)
        NK_EXPECT t2, 0, 7
        li      t0, 0xc000
        add     s2, s0, t0
        lw      t2, 0(s2)
        NK_EXPECT t2, 0, 8
        li      t0, 0x3000
        add     s3, s0, t0
        lw      t2, 0(s3)
        NK_EXPECT t2, 0, 9
        li      t0, 0xbff8
        add     s4, s0, t0
        sd      zero, 0(s4)
        ld      t2, 0(s1)
        NK_EXPECT t2, -1, 10

        /* ------------------------------------------------------------ safety partition registers */
        li      t0, 0xd000
        add     s5, s0, t0
        li      t1, 0x2a
        sw      t1, 8(s5)
        lw      t2, 8(s5)
        NK_EXPECT t2, 0x2a, 12
        lw      t3, 12(s5)
        NK_EXPECT t3, 0, 13
        fence
        lw      t4, 0(s5)
        NK_EXPECT t4, 1, 14
        sw      zero, 4(s5)

        /* ------------------------------------------------------------ the error log raises the external interrupt */
        fence
        li      t0, MIP_MEIP
        csrs    mie, t0
1:      wfi
        csrr    t1, mip
        and     t1, t1, t0
        beqz    t1, 1b

        /* ------------------------------------------------------------ and it is taken as a trap */
        la      t2, handler
        csrw    mtvec, t2
        li      s5, 0
        csrsi   mstatus, MSTATUS_MIE
        nop
        csrci   mstatus, MSTATUS_MIE
        NK_EXPECT s5, CAUSE_INTERRUPT | 11, 11

        li      a0, 0
        ret

/* The error log stays full until the SoC pops it, so the handler masks the
   interrupt instead of clearing it. */
        .balign 4
handler:
        csrr    s5, mcause
        li      t6, MIP_MEIP
        csrc    mie, t6
        mret
