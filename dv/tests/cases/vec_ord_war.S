/* ==========================================================================
 * vec_ord_war.S : scalar access, then vector access, behind a slow tile port
 * ========================================================================== */
#include "nk_test.h"

/* Partition 0 gets a tile-port bucket of one word refilled at 1/16 word a
   cycle, so that a local scalar request still waits for its token when the
   younger vector access reaches the tile port, and the two compete for the
   same token. Only a rule that keeps the vector access behind the scalar
   one gives the values checked here. */
        NK_CONFIG NK_CR_PART_0 + 0x8c, 0x80000010
        NK_CONFIG NK_CR_PART_0 + 0x90, 1
        NK_CONFIG NK_CR_COMMIT, 1

#define WORD      (NK_SMEM_BASE + 0xc000)
#define DRAIN     (NK_SMEM_BASE + 0xc040)
#define ROUNDS    24

/* A vector store of eight words empties the bucket before each round. */
        .macro  DRAIN_BUCKET
        vsetivli zero, 8, e64, m1, tu, mu
        vse64.v v8, (s1)
        vsetivli zero, 1, e64, m1, tu, mu
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        li      s0, WORD
        li      s1, DRAIN
        li      s2, 0x100
        sd      s2, 0(s0)
        vsetivli zero, 1, e64, m1, tu, mu

        /* ------------------------------------------------------------ ld, then vse64.v of the word */
        li      s4, ROUNDS
1:      addi    s3, s2, 1
        vmv.s.x v1, s3
        DRAIN_BUCKET
        ld      t0, 0(s0)
        vse64.v v1, (s0)
        bne     t0, s2, 10f
        mv      s2, s3
        addi    s4, s4, -1
        bnez    s4, 1b

        /* ------------------------------------------------------------ lw of the upper half, then vse8.v into it */
        li      s4, ROUNDS
        addi    s5, s0, 4
2:      srli    t1, s2, 32
        addi    s3, t1, 1
        vsetivli zero, 4, e32, m1, tu, mu
        vmv.v.x v2, s3
        DRAIN_BUCKET
        lwu     t0, 4(s0)
        vsetivli zero, 4, e8, m1, tu, mu
        vse8.v  v2, (s5)
        bne     t0, t1, 11f
        ld      s2, 0(s0)
        addi    s4, s4, -1
        bnez    s4, 2b

        /* ------------------------------------------------------------ lr.d, vse64.v of the word, sc.d fails */
        li      s4, ROUNDS
3:      DRAIN_BUCKET
        lr.d    t0, (s0)
        vse64.v v1, (s0)
        sc.d    t1, s2, (s0)
        beqz    t1, 12f
        addi    s4, s4, -1
        bnez    s4, 3b

        /* ------------------------------------------------------------ amoadd.d, then vle64.v of the word */
        li      s4, ROUNDS
        ld      s2, 0(s0)
4:      DRAIN_BUCKET
        li      t2, 3
        amoadd.d t0, t2, (s0)
        vle64.v v3, (s0)
        vmv.x.s t3, v3
        bne     t0, s2, 13f
        addi    s2, s2, 3
        bne     t3, s2, 14f
        addi    s4, s4, -1
        bnez    s4, 4b

        /* ------------------------------------------------------------ amoswap.d, then vse64.v, then ld */
        li      s4, ROUNDS
5:      DRAIN_BUCKET
        addi    s3, s2, 7
        vmv.s.x v1, s3
        li      t2, -1
        amoswap.d t0, t2, (s0)
        vse64.v v1, (s0)
        ld      t3, 0(s0)
        bne     t0, s2, 15f
        bne     t3, s3, 16f
        mv      s2, s3
        addi    s4, s4, -1
        bnez    s4, 5b

        li      a0, 0
        ret

10:     NK_FAIL 1
11:     NK_FAIL 2
12:     NK_FAIL 3
13:     NK_FAIL 4
14:     NK_FAIL 5
15:     NK_FAIL 6
16:     NK_FAIL 7
