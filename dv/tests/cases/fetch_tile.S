/* ==========================================================================
 * fetch_tile.S : instruction fetch from local and remote tile memory
 * ========================================================================== */
#include "nk_test.h"

        .text
        .globl  main
main:
        mv      s9, ra
        la      t0, handler
        csrw    mtvec, t0

        /* ------------------------------------------------------------ copy the routine */
        li      s0, NK_SMEM_BASE + 0x400
        li      s1, NK_SMEM_BASE + 9 * NK_SMEM_TILE_SIZE + 0x800
        .irp    dest, s0, s1
        la      t0, routine
        la      t1, routine_end
        mv      t2, \dest
1:      lw      t3, 0(t0)
        sw      t3, 0(t2)
        addi    t0, t0, 4
        addi    t2, t2, 4
        bltu    t0, t1, 1b
        .endr
        fence.i

        /* ------------------------------------------------------------ run it from each place */
        li      a0, 6
        jalr    ra, 0(s0)
        NK_EXPECT a0, 720, 1
        li      a0, 5
        jalr    ra, 0(s1)
        NK_EXPECT a0, 120, 2

        /* ------------------------------------------------------------ patch the local copy */
        li      t0, 0x00300293
        sw      t0, 0(s0)
        fence.i
        li      a0, 6
        jalr    ra, 0(s0)
        NK_EXPECT a0, 2160, 3

        /* ------------------------------------------------------------ no fetch from the control region */
        li      s10, -1
        li      t1, NK_CTRL_BASE
        jalr    ra, 0(t1)
        NK_EXPECT s10, 1, 4

        mv      ra, s9
        li      a0, 0
        ret

/* factorial of a0; the patch above makes the first word li t0, 3 */
        .balign 64
routine:
        li      t0, 1
        mv      t1, a0
2:      mul     t0, t0, t1
        addi    t1, t1, -1
        bnez    t1, 2b
        mv      a0, t0
        ret
routine_end:

        .balign 4
handler:
        csrr    s10, mcause
        csrw    mepc, ra
        mret
