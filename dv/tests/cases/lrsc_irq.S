/* ==========================================================================
 * lrsc_irq.S : a timer interrupt between an LR and its SC
 * ========================================================================== */
#include "nk_test.h"

/* An interrupt is a trap, so an SC after it fails in the core even though
   the bank still holds the reservation. A new LR after the interrupt gives
   the SC its chance back. */

#define WORD     (NK_SMEM_BASE + 0x0600)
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
        li      s6, WORD
        mv      s5, ra
        li      t0, MIP_MTIP
        csrs    mie, t0
        sd      zero, 0(s6)

        /* ------------------------------------------------------------ LR, interrupt, SC */
        lr.d    t0, (s6)
        ld      t0, 0(s0)
        addi    t0, t0, 200
        sd      t0, 0(s1)
        li      s4, 1
        call    wait_irq
        NK_EXPECT s3, CAUSE_INTERRUPT | 7, 1
        li      t1, 0x11
        sc.d    t2, t1, (s6)
        NK_EXPECT t2, 1, 2
        ld      t0, 0(s6)
        NK_EXPECT t0, 0, 3

        /* ------------------------------------------------------------ LR, interrupt, LR again, SC */
        lr.d    t0, (s6)
        ld      t0, 0(s0)
        addi    t0, t0, 200
        sd      t0, 0(s1)
        li      s4, 2
        call    wait_irq
        lr.d    t0, (s6)
        li      t1, 0x22
        sc.d    t2, t1, (s6)
        NK_EXPECT t2, 0, 4
        ld      t0, 0(s6)
        NK_EXPECT t0, 0x22, 5
        mv      ra, s5
        li      a0, 0
        ret

/* Sleeps until the handler has run s4 times, with interrupts enabled only
   in the short window after WFI. */
wait_irq:
        beq     s2, s4, 1f
        wfi
        csrsi   mstatus, MSTATUS_MIE
        csrci   mstatus, MSTATUS_MIE
        j       wait_irq
1:      ret

/* The compare write is posted, so the handler waits until the timer
   interrupt is no longer pending before it returns. */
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
