/* ==========================================================================
 * lrsc_bank_store.S : another hart's writes against reservations in two banks
 * ========================================================================== */
#include "nk_test.h"

/* Hart 3 reaches tile 3 through its own tile port, hart 9 through the
   mesh. A lies in bank 2, B in bank 3, and A2 is another row of bank 2.
   Hart 0 prepares the words and checks them at the end.

   step  holder            other hart                   holder's SC
   1     hart 3: LR A, B   hart 9 stores B              SC B fails, SC A fails in the core
   2     hart 3: LR B, A   hart 9 stores B              SC A succeeds
   3     hart 3: LR A      hart 9 stores A2             SC A succeeds
   4     hart 3: LR A      hart 9 stores the upper half SC A fails
   5     hart 3: LR A      hart 9 adds to A2            SC A succeeds
   6     hart 3: LR B      hart 9 LR B and SC B         SC B fails
   7     hart 9: LR A, B   hart 3 stores A              SC B succeeds
   8     hart 9: LR A      hart 3 stores B              SC A succeeds */

#define FLAGS    0x10000f00
#define WORD_A   (NK_SMEM_BASE + 3 * NK_SMEM_TILE_SIZE + 0x0210)
#define WORD_B   (WORD_A + 8)
#define WORD_A2  (WORD_A + 64)
#define READY    0x600df1a6c0ffee88

        NK_CONFIG NK_CR_FETCH_EN, 0x209

/* flags: 0 READY, 8 harts done, 16 steps of hart 3, 24 steps of hart 9 */
        .macro  WAIT_FLAG offset, value
        li      t6, \value
1:      ld      t5, \offset(s0)
        bne     t5, t6, 1b
        .endm

        .macro  SET_FLAG offset, value
        fence
        li      t6, \value
        sd      t6, \offset(s0)
        .endm

        .text
        .globl  main
main:
        mv      s11, a0
        li      s0, FLAGS
        li      s1, WORD_A
        li      s2, WORD_B
        li      s3, WORD_A2
        beqz    s11, coordinator
        li      t2, READY
2:      ld      t1, 0(s0)
        bne     t1, t2, 2b
        li      t0, 9
        beq     s11, t0, partner

        /* ==================================================================
         * Hart 3
         * ================================================================== */
        lr.d    t0, (s1)
        lr.d    t0, (s2)
        SET_FLAG 16, 1
        WAIT_FLAG 24, 1
        li      t1, 0x1b
        sc.d    t2, t1, (s2)
        NK_EXPECT t2, 1, 1
        sc.d    t2, t1, (s1)
        NK_EXPECT t2, 1, 2

        lr.d    t0, (s2)
        lr.d    t0, (s1)
        SET_FLAG 16, 2
        WAIT_FLAG 24, 2
        li      t1, 0x2a
        sc.d    t2, t1, (s1)
        NK_EXPECT t2, 0, 3

        lr.d    t0, (s1)
        SET_FLAG 16, 3
        WAIT_FLAG 24, 3
        li      t1, 0x3a
        sc.d    t2, t1, (s1)
        NK_EXPECT t2, 0, 4

        lr.d    t0, (s1)
        SET_FLAG 16, 4
        WAIT_FLAG 24, 4
        li      t1, 0x4a
        sc.d    t2, t1, (s1)
        NK_EXPECT t2, 1, 5

        lr.d    t0, (s1)
        SET_FLAG 16, 5
        WAIT_FLAG 24, 5
        li      t1, 0x5a
        sc.d    t2, t1, (s1)
        NK_EXPECT t2, 0, 6

        lr.d    t0, (s2)
        SET_FLAG 16, 6
        WAIT_FLAG 24, 6
        li      t1, 0x6b
        sc.d    t2, t1, (s2)
        NK_EXPECT t2, 1, 7

        WAIT_FLAG 24, 7
        li      t1, 0x77
        sd      t1, 0(s1)
        SET_FLAG 16, 8

        WAIT_FLAG 24, 8
        li      t1, 0x99
        sd      t1, 0(s2)
        SET_FLAG 16, 9
        j       done

        /* ==================================================================
         * Hart 9
         * ================================================================== */
partner:
        WAIT_FLAG 16, 1
        li      t1, 0x11
        sd      t1, 0(s2)
        SET_FLAG 24, 1

        WAIT_FLAG 16, 2
        li      t1, 0x22
        sd      t1, 0(s2)
        SET_FLAG 24, 2

        WAIT_FLAG 16, 3
        li      t1, 0x33
        sd      t1, 0(s3)
        SET_FLAG 24, 3

        WAIT_FLAG 16, 4
        li      t1, 0x44
        sw      t1, 4(s1)
        SET_FLAG 24, 4

        WAIT_FLAG 16, 5
        li      t1, 1
        amoadd.d zero, t1, (s3)
        SET_FLAG 24, 5

        WAIT_FLAG 16, 6
        lr.d    t0, (s2)
        li      t1, 0x66
        sc.d    t2, t1, (s2)
        NK_EXPECT t2, 0, 8
        SET_FLAG 24, 6

        lr.d    t0, (s1)
        lr.d    t0, (s2)
        SET_FLAG 24, 7
        WAIT_FLAG 16, 8
        li      t1, 0x88
        sc.d    t2, t1, (s2)
        NK_EXPECT t2, 0, 9

        lr.d    t0, (s1)
        SET_FLAG 24, 8
        WAIT_FLAG 16, 9
        li      t1, 0xaa
        sc.d    t2, t1, (s1)
        NK_EXPECT t2, 0, 10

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
        sd      zero, 8(s0)
        sd      zero, 16(s0)
        sd      zero, 24(s0)
        fence
        li      t0, READY
        sd      t0, 0(s0)
        WAIT_FLAG 8, 2
        fence
        ld      t0, 0(s1)
        NK_EXPECT t0, 0xaa, 11
        ld      t0, 0(s2)
        NK_EXPECT t0, 0x99, 12
        ld      t0, 0(s3)
        NK_EXPECT t0, 0x34, 13
        sd      zero, 0(s0)
        li      a0, 0
        ret
