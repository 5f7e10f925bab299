/* ==========================================================================
 * part_sc_local.S : an SC the core fails itself is still blocked by a window
 * ========================================================================== */
#include "nk_test.h"

/* An SC whose address differs from the last LR's, or that follows a trap,
   fails in the core without a request. The tile port still checks it, so a
   window blocks it like any other SC and rd keeps its old value. In a
   permitted page it writes 1 to rd and leaves memory alone. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm

#define RW_PAGE   0x10000000
#define R_PAGE    0x10001000
#define NONE_PAGE 0x10002000

        WINDOW(1, 0, 0x80000, 0x80eff, 7)
        WINDOW(1, 1, 0x10000, 0x10000, 3)
        WINDOW(1, 2, 0x10001, 0x10001, 1)
        NK_CONFIG NK_CR_TILE_PART, 0x1
        NK_CONFIG NK_CR_COMMIT, 0x3

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s10, -1
        li      a1, RW_PAGE
        li      a2, R_PAGE
        li      a3, NONE_PAGE
        sd      zero, 0(a1)

        /* ------------------------------------------------------------ address differs from the LR */
        lr.d    t0, (a1)
        li      t1, 7
        li      t2, 9
        sc.d    t2, t1, (a3)
        NK_EXPECT s10, 7, 1
        NK_EXPECT s11, NONE_PAGE, 2
        NK_EXPECT t2, 9, 3

        /* ------------------------------------------------------------ no LR at all, read-only page */
        li      s10, -1
        sc.w    t2, t1, (a2)
        NK_EXPECT s10, 7, 4
        NK_EXPECT t2, 9, 5

        /* ------------------------------------------------------------ a trap between LR and SC */
        lr.d    t0, (a2)
        ecall
        NK_EXPECT s10, 11, 6
        li      s10, -1
        sc.d    t2, t1, (a2)
        NK_EXPECT s10, 7, 7
        NK_EXPECT t2, 9, 8

        /* ------------------------------------------------------------ the same SC reaching the tile port */
        li      s10, -1
        lr.d    t0, (a2)
        sc.d    t2, t1, (a2)
        NK_EXPECT s10, 7, 9
        NK_EXPECT t2, 9, 10

        /* ------------------------------------------------------------ failed in the core, permitted page */
        li      s10, -1
        addi    t4, a1, 8
        lr.d    t0, (t4)
        sc.d    t2, t1, (a1)
        NK_EXPECT s10, -1, 11
        NK_EXPECT t2, 1, 12
        ld      t3, 0(a1)
        NK_EXPECT t3, 0, 13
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
