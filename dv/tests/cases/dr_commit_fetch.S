/* ==========================================================================
 * dr_commit_fetch.S : a commit takes execute permission from running code
 * ========================================================================== */
#include "nk_test.h"

/* Harts 1 to 3 run in partition 1, each in a loop of code that its window
   lets it execute: hart 1 a loop of ALU instructions in its own tile, hart
   2 a loop with a local load in its own tile, and hart 3 a loop in tile 9
   that ends in FENCE.I, so that its instruction refills never stop. While
   the loops run, the SoC commits a table that keeps read and write
   permission on the three code pages and removes execute permission, then
   moves mtime to 2^33 (marker 2).

   The instructions that the pipeline holds when the instruction caches are
   invalidated were fetched under the old table. The core fetches them
   again, so each loop stops with an instruction access fault at a PC
   inside it, and a later call faults at its entry. Where the model takes
   the fault is decided by the comparison of every retirement. The
   standalone model leaves out the run-time writes: there marker 2 never
   comes, the waits end after POLLS reads, and every loop runs to its end. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm
#define CR_MTIME_HI     0x001c

#define FLAGS      0x10000f00
#define CODE1      0x10020000
#define CODE2      0x10040000
#define DATA2      0x10041000
#define CODE3      0x10120000
#define MTIME      (NK_CTRL_BASE + NK_HR_MTIME_OFFSET)
#define READY      0x600df1a6c0ffee22
#define POLLS      6000

        /* ------------------------------------------------------------ tables before the start */
        WINDOW(1, 0, 0x80000, 0x80eff, 7)
        WINDOW(1, 1, 0x02000, 0x0200f, 3)
        WINDOW(1, 2, 0x10000, 0x10000, 3)
        WINDOW(1, 3, 0x10020, 0x10020, 7)
        WINDOW(1, 4, 0x10040, 0x10040, 7)
        WINDOW(1, 5, 0x10041, 0x10041, 3)
        WINDOW(1, 6, 0x10120, 0x10120, 7)
        NK_CONFIG NK_CR_TILE_PART, 0x54
        NK_CONFIG NK_CR_COMMIT, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0xf

        /* ------------------------------------------------------------ while the harts run */
        NK_CONFIG_RUN 8000, CR_MTIME_HI, 1
        NK_CONFIG_RUN 300, CR_WIN(1, 3) + 8, 3
        NK_CONFIG_RUN 0, CR_WIN(1, 4) + 8, 3
        NK_CONFIG_RUN 0, CR_WIN(1, 6) + 8, 3
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x2
        NK_CONFIG_RUN 0, CR_MTIME_HI, 2

/* FLAGS: 0 READY, 8 harts done */

        .text
        .globl  main
main:
        mv      s11, a0
        mv      s9, ra
        li      s0, FLAGS
        beqz    s11, observer
        la      t0, handler
        csrw    mtvec, t0
        li      s10, -1

        /* ------------------------------------------------------------ the hart's loop into its page */
        /* s2 entry, s3 iterations of the long run, a3 and a4 the routine */
        li      t0, 1
        bne     s11, t0, 1f
        li      s2, CODE1
        li      s3, 400
        la      a3, alu_loop
        la      a4, alu_loop_end
        j       3f
1:      li      t0, 2
        bne     s11, t0, 2f
        li      s2, CODE2
        li      s3, 500
        la      a3, load_loop
        la      a4, load_loop_end
        j       3f
2:      li      s2, CODE3
        li      s3, 30
        la      a3, refill_loop
        la      a4, refill_loop_end
3:      sub     s4, a4, a3
        add     s4, s4, s2
        mv      t2, s2
4:      lw      t1, 0(a3)
        sw      t1, 0(t2)
        addi    a3, a3, 4
        addi    t2, t2, 4
        bltu    a3, a4, 4b
        li      t0, DATA2
        li      t1, 3
        sd      t1, 0(t0)
        fence
        fence.i

        /* one short run under the first table */
        li      a0, 2
        li      a1, DATA2
        jalr    ra, 0(s2)
        NK_EXPECT s10, -1, 1

        li      t2, READY
5:      ld      t1, 0(s0)
        bne     t1, t2, 5b

        /* ------------------------------------------------------------ the long run across the commit */
        li      a0, 1
        call    wait_marker
        mv      a0, s3
        li      a1, DATA2
        jalr    ra, 0(s2)
        mv      s5, a0
        li      a0, 2
        call    wait_marker
        li      t0, MTIME
        ld      t1, 0(t0)
        li      t2, 2
        slli    t2, t2, 32
        bltu    t1, t2, 7f

        /* the loop stopped inside itself, and a later call stops at once */
        NK_EXPECT s10, 1, 2
        bne     s8, s7, wrong_tval
        bltu    s7, s2, wrong_tval
        bgeu    s7, s4, wrong_tval
        beqz    s5, ran_out
        li      s10, -1
        li      a0, 1
        jalr    ra, 0(s2)
        NK_EXPECT s10, 1, 3
        bne     s8, s2, wrong_tval
        j       8f

        /* no commit: the loop ran to its end */
7:      NK_EXPECT s10, -1, 4
        NK_EXPECT s5, 0, 5

8:      fence
        addi    t0, s0, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        mv      ra, s9
        li      a0, 0
        ret

wrong_tval:
        NK_FAIL 6
ran_out:
        NK_FAIL 7

/* Waits until mtime reaches a0 x 2^32 or POLLS reads have passed. */
wait_marker:
        li      t3, POLLS
        slli    t4, a0, 32
        li      t5, MTIME
9:      ld      t6, 0(t5)
        bgeu    t6, t4, 10f
        addi    t3, t3, -1
        bnez    t3, 9b
10:     ret

/* An instruction access fault returns to the caller, with mcause in s10,
   mtval in s8 and mepc in s7. */
        .balign 4
handler:
        csrr    s10, mcause
        csrr    s8, mtval
        csrr    s7, mepc
        li      t6, 1
        bne     s10, t6, unexpected
        csrw    mepc, ra
        mret
unexpected:
        NK_FAIL 8

        /* ==================================================================
         * The loops, copied into the code pages. Each runs a0 times and
         * returns with a0 at zero.
         * ================================================================== */
        .balign 64
alu_loop:
        addi    t0, t0, 1
        xor     t1, t1, t0
        add     t2, t2, t1
        slli    t3, t2, 3
        sub     t4, t3, t0
        or      t5, t4, t1
        and     t6, t5, t2
        add     t1, t1, t6
        srli    t3, t1, 5
        xor     t2, t2, t3
        addi    a0, a0, -1
        bnez    a0, alu_loop
        ret
alu_loop_end:

        .balign 64
load_loop:
        ld      t0, 0(a1)
        add     t1, t1, t0
        slli    t2, t1, 1
        xor     t3, t3, t2
        add     t4, t4, t3
        addi    a0, a0, -1
        bnez    a0, load_loop
        ret
load_loop_end:

        .balign 64
refill_loop:
        .rept   60
        addi    t0, t0, 1
        .endr
        fence.i
        addi    a0, a0, -1
        bnez    a0, refill_loop
        ret
refill_loop_end:

        /* ==================================================================
         * Hart 0, partition 0: releases the harts and waits for them
         * ================================================================== */
observer:
        sd      zero, 8(s0)
        fence
        li      t0, READY
        sd      t0, 0(s0)
        li      t2, 3
11:     ld      t0, 8(s0)
        bne     t0, t2, 11b
        fence
        sd      zero, 0(s0)
        mv      ra, s9
        li      a0, 0
        ret
