/* ==========================================================================
 * lrsc_race.S : LR/SC races on one word from harts of two partitions
 * ========================================================================== */
#include "nk_test.h"

/* tile 1 moves to partition 1; both partitions open every page */
        NK_CONFIG NK_CR_TILE_PART, 0x4
        NK_CONFIG NK_CR_PART_0 + 0x100, 0
        NK_CONFIG NK_CR_PART_0 + 0x104, 0xfffffff
        NK_CONFIG NK_CR_PART_0 + 0x108, 7
        NK_CONFIG NK_CR_COMMIT, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0x3

#define WORD  (NK_SMEM_BASE + 6 * NK_SMEM_TILE_SIZE + 0x300)
#define ROUNDS 100
#define READY  0x600df1a6c0ffee33

        .text
        .globl  main
main:
        li      s0, WORD
        addi    s1, s0, 64
        addi    s4, s0, 128
        addi    s5, s0, 192
        li      s2, ROUNDS
        li      s3, 0

        /* ------------------------------------------------------------ hart 0 clears the shared words */
        li      t2, READY
        bnez    a0, 5f
        sd      zero, 0(s0)
        sd      zero, 0(s4)
        fence
        sd      t2, 0(s5)
        j       6f
5:      ld      t3, 0(s5)
        bne     t3, t2, 5b
6:

        /* ------------------------------------------------------------ increments, counting failed SCs */
1:      lr.d    t0, (s0)
        addi    t0, t0, 1
        sc.d    t1, t0, (s0)
        add     s3, s3, t1
        bnez    t1, 1b
        addi    s2, s2, -1
        bnez    s2, 1b

        /* ------------------------------------------------------------ a plain store breaks a reservation */
        lr.d    t0, (s1)
        sd      t0, 8(s1)
        fence

        li      t2, 1
        amoadd.d zero, t2, (s4)
        bnez    a0, 3f
2:      ld      t3, 0(s4)
        li      t4, 2
        bne     t3, t4, 2b
        ld      t5, 0(s0)
        NK_EXPECT t5, 2 * ROUNDS, 1
        sd      zero, 0(s5)
3:      li      a0, 0
        ret
