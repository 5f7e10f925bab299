/* ==========================================================================
 * ipi.S : software interrupt between two harts of one partition
 * ========================================================================== */
#include "nk_test.h"

        NK_CONFIG NK_CR_FETCH_EN, 0x3

#define FLAGS (NK_SMEM_BASE + 0x200)

        .text
        .globl  main
main:
        li      s0, FLAGS
        li      s1, NK_CTRL_BASE + NK_HR_MSIP_OFFSET
        bnez    a0, receiver

        /* ------------------------------------------------------------ hart 0 sends */
        sd      zero, 0(s0)
        fence
        li      t0, 1
        sw      t0, 4(s1)
1:      ld      t1, 0(s0)
        beqz    t1, 1b
        NK_EXPECT t1, CAUSE_INTERRUPT | 3, 1
        lw      t2, 4(s1)
        NK_EXPECT t2, 0, 2
        li      a0, 0
        ret

        /* ------------------------------------------------------------ hart 1 waits */
receiver:
        la      t0, handler
        csrw    mtvec, t0
        li      s2, 0
        li      t0, MIP_MSIP
        csrs    mie, t0
2:      bnez    s2, 3f
        wfi
        csrsi   mstatus, MSTATUS_MIE
        csrci   mstatus, MSTATUS_MIE
        j       2b
3:      fence
        sd      s3, 0(s0)
        li      a0, 0
        ret

        .balign 4
handler:
        csrr    s3, mcause
        sw      zero, 4(s1)
        fence
        li      s2, 1
        mret
