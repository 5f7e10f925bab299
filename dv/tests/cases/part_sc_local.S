/* ==========================================================================
 * part_sc_local.S : an SC the core fails itself is never blocked by a window
 * ========================================================================== */
#include "nk_test.h"

/* An SC whose address differs from the last LR's, or that follows a trap,
   fails in the core without a request, so the tile port never sees it and
   its window cannot fault it: rd is 1 and nothing traps. An SC that does
   reach the tile port is blocked as usual. */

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
        sc.d    t2, t1, (a3)
        NK_EXPECT s10, -1, 1
        NK_EXPECT t2, 1, 2

        /* ------------------------------------------------------------ no LR at all */
        sc.w    t2, t1, (a2)
        NK_EXPECT s10, -1, 3
        NK_EXPECT t2, 1, 4

        /* ------------------------------------------------------------ a trap between LR and SC */
        lr.d    t0, (a2)
        ecall
        NK_EXPECT s10, 11, 5
        li      s10, -1
        sc.d    t2, t1, (a2)
        NK_EXPECT s10, -1, 6
        NK_EXPECT t2, 1, 7

        /* ------------------------------------------------------------ the same SC reaching the tile port */
        lr.d    t0, (a2)
        sc.d    t2, t1, (a2)
        NK_EXPECT s10, 7, 8
        li      a0, 0
        ret

        .balign 4
handler:
        csrr    s10, mcause
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
