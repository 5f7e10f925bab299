/* ==========================================================================
 * part_lrsc_home.S : LR/SC races between a home hart and remote partitions
 * ========================================================================== */
#include "nk_test.h"

/* The shared page lies in tile 6. Hart 6 (partition 1) reaches it through
   its own tile port, and harts 1 and 9 (partition 2) through the mesh from
   rows 0 and 2. Hart 11 (partition 3) may only read the page. The three
   writers first race LR/SC increments of a doubleword and a word and AMO
   increments of a counter, then hold and break each other's reservations
   on one word in the steps below. Hart 0 stays in partition 0, prepares the
   words and checks them at the end.

   step  holder         other hart                          holder's SC
   1     hart 6         hart 1 stores the upper half        fails
   2     hart 6         hart 9 adds to another row's word   succeeds
   3     hart 6         hart 11 LR, then SC blocked         succeeds
   4     hart 1         hart 6 stores the word              fails
   5     hart 9         hart 6 LR and SC                    fails */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm

#define FLAGS    0x10000f00
#define SHARED   0x100c0000
#define COUNTER  (SHARED + 0x000)
#define WORD32   (SHARED + 0x008)
#define AMOS     (SHARED + 0x010)
#define HELD     (SHARED + 0x100)
#define READY    0x600df1a6c0ffee77
#define ROUNDS   24
#define WRITERS  3
#define STEP2    0x100
#define STEP3    0x3333
#define STEP4    0x4444
#define STEP5    0x5555

        .irp    p, 1, 2, 3
        WINDOW(\p, 0, 0x80000, 0x80eff, 7)
        WINDOW(\p, 1, 0x10000, 0x10000, 3)
        .endr
        WINDOW(1, 2, 0x100c0, 0x100c0, 3)
        WINDOW(2, 2, 0x100c0, 0x100c0, 3)
        WINDOW(3, 2, 0x100c0, 0x100c0, 1)
        NK_CONFIG NK_CR_TILE_PART, 0xc81008
        NK_CONFIG NK_CR_COMMIT, 0xf
        NK_CONFIG NK_CR_FETCH_EN, 0xa43

/* flags: 0 READY, 8 harts done, 16 steps of hart 6, 24 steps of the others */
        .macro  WAIT_FLAG offset, value
        li      t6, \value
1:      ld      t5, \offset(s0)
        bne     t5, t6, 1b
        .endm

        .macro  SET_FLAG offset, value
        li      t6, \value
        sd      t6, \offset(s0)
        .endm

        .text
        .globl  main
main:
        mv      s11, a0
        li      s0, FLAGS
        li      s1, COUNTER
        li      s2, WORD32
        li      s3, AMOS
        li      s4, HELD
        beqz    s11, coordinator
        li      t2, READY
2:      ld      t1, 0(s0)
        bne     t1, t2, 2b
        li      t0, 11
        beq     s11, t0, reader

        /* ------------------------------------------------------------ harts 1, 6 and 9: increments */
        li      s5, ROUNDS
3:      lr.d    t0, (s1)
        addi    t0, t0, 1
        sc.d    t1, t0, (s1)
        bnez    t1, 3b
4:      lr.w    t0, (s2)
        addi    t0, t0, 1
        sc.w    t1, t0, (s2)
        bnez    t1, 4b
        li      t1, 1
        amoadd.d zero, t1, (s3)
        addi    s5, s5, -1
        bnez    s5, 3b
        li      t0, 1
        beq     s11, t0, hart1
        li      t0, 9
        beq     s11, t0, hart9

        /* ==================================================================
         * Hart 6, through its own tile port
         * ================================================================== */
        lr.d    t0, (s4)
        SET_FLAG 16, 1
        WAIT_FLAG 24, 1
        li      t1, 0x1111
        sc.d    t2, t1, (s4)
        NK_EXPECT t2, 1, 1

        lr.d    t0, (s4)
        SET_FLAG 16, 2
        WAIT_FLAG 24, 2
        li      t1, 0x2222
        sc.d    t2, t1, (s4)
        NK_EXPECT t2, 0, 2

        lr.d    t0, (s4)
        SET_FLAG 16, 3
        WAIT_FLAG 24, 3
        li      t1, STEP3
        sc.d    t2, t1, (s4)
        NK_EXPECT t2, 0, 3
        fence
        SET_FLAG 16, 0x13

        WAIT_FLAG 24, 4
        li      t1, STEP4
        sd      t1, 0(s4)
        fence
        SET_FLAG 16, 4

        WAIT_FLAG 24, 5
        lr.d    t0, (s4)
        li      t1, STEP5
        sc.d    t2, t1, (s4)
        NK_EXPECT t2, 0, 4
        fence
        SET_FLAG 16, 5
        j       done

        /* ==================================================================
         * Hart 1, partition 2, from row 0
         * ================================================================== */
hart1:
        WAIT_FLAG 16, 1
        li      t1, 0x33
        sw      t1, 4(s4)
        fence
        SET_FLAG 24, 1

        WAIT_FLAG 16, 0x13
        lr.d    t0, (s4)
        SET_FLAG 24, 4
        WAIT_FLAG 16, 4
        li      t1, 0x1414
        sc.d    t2, t1, (s4)
        NK_EXPECT t2, 1, 5
        j       done

        /* ==================================================================
         * Hart 9, partition 2, from row 2
         * ================================================================== */
hart9:
        WAIT_FLAG 16, 2
        li      t1, STEP2
        addi    t0, s4, 64
        amoadd.d zero, t1, (t0)
        SET_FLAG 24, 2

        WAIT_FLAG 16, 4
        lr.d    t0, (s4)
        SET_FLAG 24, 5
        WAIT_FLAG 16, 5
        li      t1, 0x1515
        sc.d    t2, t1, (s4)
        NK_EXPECT t2, 1, 6
        j       done

        /* ==================================================================
         * Hart 11, partition 3, may only read
         * ================================================================== */
reader:
        la      t0, handler
        csrw    mtvec, t0
        li      s10, -1
        WAIT_FLAG 16, 3
        lr.d    t0, (s4)
        NK_EXPECT s10, -1, 7
        li      t1, 0x1313
        sc.d    t2, t1, (s4)
        NK_EXPECT s10, 7, 8
        li      s10, -1
        amoadd.d zero, t1, (s3)
        NK_EXPECT s10, 7, 9
        SET_FLAG 24, 3

done:
        fence
        addi    t0, s0, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        li      a0, 0
        ret

        /* ==================================================================
         * Hart 0 prepares the words and checks them
         * ================================================================== */
coordinator:
        sd      zero, 0(s1)
        sd      zero, 0(s2)
        sd      zero, 0(s3)
        sd      zero, 0(s4)
        sd      zero, 64(s4)
        sd      zero, 8(s0)
        sd      zero, 16(s0)
        sd      zero, 24(s0)
        fence
        li      t0, READY
        sd      t0, 0(s0)
        WAIT_FLAG 8, WRITERS + 1
        fence
        ld      t0, 0(s1)
        NK_EXPECT t0, WRITERS * ROUNDS, 10
        ld      t0, 0(s2)
        NK_EXPECT t0, WRITERS * ROUNDS, 11
        ld      t0, 0(s3)
        NK_EXPECT t0, WRITERS * ROUNDS, 12
        ld      t0, 0(s4)
        NK_EXPECT t0, STEP5, 13
        ld      t0, 64(s4)
        NK_EXPECT t0, STEP2, 14
        sd      zero, 0(s0)
        li      a0, 0
        ret

/* An access fault leaves mcause in s10 and skips the instruction. */
        .balign 4
handler:
        csrr    s10, mcause
        csrr    t6, mepc
        addi    t6, t6, 4
        csrw    mepc, t6
        mret
