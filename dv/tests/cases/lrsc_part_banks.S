/* ==========================================================================
 * lrsc_part_banks.S : LR/SC race of two partitions across banks
 * ========================================================================== */
#include "nk_test.h"

/* Hart 2 (partition 1) and hart 7 (partition 2) race LR/SC increments of
   one word W in bank 3 of tile 6. Before each increment each of them
   reserves a word of its own in another bank (P2 in bank 1, P7 in bank 5)
   and one in W's bank (Q2, Q7), so the banks hold several reservations of
   both harts while they race. A load between each LR and SC of W widens
   the window in which the other hart can break the reservation. A
   repeated SC after each increment must fail and leave W alone. Hart 11
   (partition 3) adds to P2 and P7 meanwhile. Hart 0 stays in partition 0,
   prepares the words and checks them. */

#define CR_WIN(p, w)    (0x1100 + 0x100 * (p) + 0x10 * (w))
#define WINDOW(p, w, first, last, perm) \
        NK_CONFIG CR_WIN(p, w), first; \
        NK_CONFIG CR_WIN(p, w) + 4, last; \
        NK_CONFIG CR_WIN(p, w) + 8, perm

#define FLAGS    0x10000f00
#define SHARED   0x100c0000
#define WORD_W   (SHARED + 0x018)
#define WORD_P2  (SHARED + 0x008)
#define WORD_P7  (SHARED + 0x028)
#define WORD_Q2  (SHARED + 0x058)
#define WORD_Q7  (SHARED + 0x098)
#define READY    0x600df1a6c0ffee99
#define ROUNDS   24
#define ADDS     24

        .irp    p, 1, 2, 3
        WINDOW(\p, 0, 0x80000, 0x80eff, 7)
        WINDOW(\p, 1, 0x10000, 0x10000, 3)
        WINDOW(\p, 2, 0x100c0, 0x100c0, 3)
        .endr
        NK_CONFIG NK_CR_TILE_PART, 0xc08010
        NK_CONFIG NK_CR_COMMIT, 0xf
        NK_CONFIG NK_CR_FETCH_EN, 0x885

/* flags: 0 READY, 8 harts done */
        .macro  WAIT_FLAG offset, value
        li      t6, \value
1:      ld      t5, \offset(s0)
        bne     t5, t6, 1b
        .endm

        .text
        .globl  main
main:
        mv      s11, a0
        li      s0, FLAGS
        li      s1, WORD_W
        beqz    s11, coordinator
        li      t2, READY
2:      ld      t1, 0(s0)
        bne     t1, t2, 2b
        li      t0, 11
        beq     s11, t0, adder

        /* ------------------------------------------------------------ harts 2 and 7 */
        li      s2, WORD_P2
        li      s3, WORD_Q2
        li      t0, 7
        bne     s11, t0, 3f
        li      s2, WORD_P7
        li      s3, WORD_Q7
3:      li      s4, ROUNDS
        li      s5, 0
4:      lr.d    t0, (s2)
        lr.d    t0, (s3)
5:      lr.d    t0, (s1)
        ld      t3, 0(s2)
        addi    t0, t0, 1
        sc.d    t1, t0, (s1)
        add     s5, s5, t1
        bnez    t1, 5b
        li      t2, 0x7777
        sc.d    t1, t2, (s1)
        NK_EXPECT t1, 1, 1
        addi    s4, s4, -1
        bnez    s4, 4b
        j       done

        /* ------------------------------------------------------------ hart 11 */
adder:
        li      s2, WORD_P2
        li      s3, WORD_P7
        li      s4, ADDS
        li      t1, 1
6:      amoadd.d zero, t1, (s2)
        amoadd.d zero, t1, (s3)
        addi    s4, s4, -1
        bnez    s4, 6b

done:
        fence
        addi    t0, s0, 8
        li      t1, 1
        amoadd.d zero, t1, (t0)
        li      a0, 0
        ret

        /* ------------------------------------------------------------ hart 0 */
coordinator:
        li      s2, WORD_P2
        li      s3, WORD_P7
        li      s4, WORD_Q2
        li      s5, WORD_Q7
        sd      zero, 0(s1)
        sd      zero, 0(s2)
        sd      zero, 0(s3)
        sd      zero, 0(s4)
        sd      zero, 0(s5)
        sd      zero, 8(s0)
        fence
        li      t0, READY
        sd      t0, 0(s0)
        WAIT_FLAG 8, 3
        fence
        ld      t0, 0(s1)
        NK_EXPECT t0, 2 * ROUNDS, 2
        ld      t0, 0(s2)
        NK_EXPECT t0, ADDS, 3
        ld      t0, 0(s3)
        NK_EXPECT t0, ADDS, 4
        ld      t0, 0(s4)
        NK_EXPECT t0, 0, 5
        ld      t0, 0(s5)
        NK_EXPECT t0, 0, 6
        sd      zero, 0(s0)
        li      a0, 0
        ret
