/* ==========================================================================
 * lrsc_bank_dram.S : LR, SC and AMOs outside tile memory
 * ========================================================================== */
#include "nk_test.h"

/* LR, SC and AMOs are performed only in tile memory. Elsewhere the tile
   port blocks them: an LR with a load access fault, an SC or AMO with a
   store/AMO access fault, mtval holding the address, memory unchanged. The
   fault is a trap, so it also ends the core's record of the last LR. An SC
   is checked before the core decides its result, so an SC to DRAM faults
   whether or not the hart holds a reservation. */

#define TILE_WORD  (NK_SMEM_BASE + 0x0800)
#define CTRL_WORD  (NK_CTRL_BASE + NK_HR_MTIMECMP_OFFSET)
#define OLD        0x0123456789abcdef

/* mcause in s10, mtval in s11, rd untouched */
        .macro  EXPECT_FAULT cause, addr, code
        NK_EXPECT s10, \cause, \code
        bne     s11, \addr, 97f
        li      s10, -1
        li      s11, -1
        j       96f
97:     NK_FAIL \code + 100
96:
        .endm

        .text
        .globl  main
main:
        la      t0, handler
        csrw    mtvec, t0
        li      s10, -1
        li      s11, -1
        li      s1, TILE_WORD
        la      s2, dram_word
        li      s3, CTRL_WORD
        li      s4, 0x5555
        sd      zero, 0(s1)

        /* ------------------------------------------------------------ LR in tile memory, then in DRAM */
        lr.d    t0, (s1)
        lr.d    t0, (s2)
        EXPECT_FAULT 5, s2, 1
        sc.d    t1, s4, (s1)
        NK_EXPECT t1, 1, 2
        ld      t0, 0(s1)
        NK_EXPECT t0, 0, 3

        /* ------------------------------------------------------------ SC to DRAM without a reservation */
        li      t1, 9
        sc.d    t1, s4, (s2)
        EXPECT_FAULT 7, s2, 4
        NK_EXPECT t1, 9, 5

        /* ------------------------------------------------------------ SC to DRAM after an LR in tile memory */
        lr.d    t0, (s1)
        sc.d    t1, s4, (s2)
        EXPECT_FAULT 7, s2, 6
        NK_EXPECT t1, 9, 7
        sc.d    t1, s4, (s1)
        NK_EXPECT t1, 1, 8

        /* ------------------------------------------------------------ AMO to DRAM */
        amoadd.d t1, s4, (s2)
        EXPECT_FAULT 7, s2, 9
        NK_EXPECT t1, 1, 10
        ld      t0, 0(s2)
        NK_EXPECT t0, OLD, 11

        /* ------------------------------------------------------------ LR and SC of a DRAM word */
        addi    s5, s2, 4
        lr.w    t0, (s5)
        EXPECT_FAULT 5, s5, 12
        sc.w    t1, s4, (s5)
        EXPECT_FAULT 7, s5, 13
        ld      t0, 0(s2)
        NK_EXPECT t0, OLD, 14

        /* ------------------------------------------------------------ the control region */
        lr.w    t0, (s3)
        EXPECT_FAULT 5, s3, 15
        sc.w    t1, s4, (s3)
        EXPECT_FAULT 7, s3, 16

        /* ------------------------------------------------------------ tile memory still works */
        lr.d    t0, (s1)
        sc.d    t1, s4, (s1)
        NK_EXPECT t1, 0, 17
        ld      t0, 0(s1)
        NK_EXPECT t0, 0x5555, 18
        li      a0, 0
        ret

/* A fault leaves mcause in s10 and mtval in s11 and skips the instruction. */
        .balign 4
handler:
        csrr    s10, mcause
        csrr    s11, mtval
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret

        .data
        .balign 8
dram_word:
        .dword  OLD
