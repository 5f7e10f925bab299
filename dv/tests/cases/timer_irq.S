/* ==========================================================================
 * timer_irq.S : machine timer interrupt from mtime and mtimecmp
 * ========================================================================== */
#include "nk_test.h"

#define MTIME    (NK_CTRL_BASE + NK_HR_MTIME_OFFSET)
#define MTIMECMP (NK_CTRL_BASE + NK_HR_MTIMECMP_OFFSET)

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s0, MTIME
        li      s1, MTIMECMP
        li      s2, 0
        mv      s5, ra

        /* ------------------------------------------------------------ 64-bit compare write */
        ld      t0, 0(s0)
        addi    t0, t0, 400
        sd      t0, 0(s1)
        li      t0, MIP_MTIP
        csrs    mie, t0
        li      s4, 1
        call    wait_irq
        NK_EXPECT s3, CAUSE_INTERRUPT | 7, 1

        /* ------------------------------------------------------------ two 32-bit halves */
        lw      t0, 0(s0)
        lw      t1, 4(s0)
        li      t2, -1
        sw      t2, 4(s1)
        addi    t0, t0, 300
        sw      t0, 0(s1)
        sw      t1, 4(s1)
        li      s4, 2
        call    wait_irq

        /* ------------------------------------------------------------ readback of the compare value */
        ld      t0, 0(s1)
        NK_EXPECT t0, -1, 2
        mv      ra, s5
        li      a0, 0
        ret

/* Sleeps until the handler has run s4 times. The interrupt is taken only
   in the short MIE window after WFI, so it cannot slip in between the
   check and the WFI. */
wait_irq:
        beq     s2, s4, 1f
        wfi
        csrsi   mstatus, MSTATUS_MIE
        csrci   mstatus, MSTATUS_MIE
        j       wait_irq
1:      ret

/* The compare write is posted, so the timer interrupt stays pending until
   nk_part has performed it. The handler waits for that before it returns,
   or the interrupt would be taken a second time. */
        .balign 4
handler:
        csrr    s3, mcause
        li      t6, -1
        sd      t6, 0(s1)
        fence
        li      t5, MIP_MTIP
1:      csrr    t4, mip
        and     t4, t4, t5
        bnez    t4, 1b
        addi    s2, s2, 1
        mret
