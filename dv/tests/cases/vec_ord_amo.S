/* ==========================================================================
 * vec_ord_amo.S : AMOs and LR/SC after vector accesses, two harts
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

        NK_CONFIG NK_CR_FETCH_EN, 0x21

#define LOCAL     (NK_SMEM_BASE + 0xa000)
#define REMOTE    (NK_SMEM_BASE + 9 * NK_SMEM_TILE_SIZE + 0xa000)
#define AREA      512
#define HELPER    5
#define SHARED_R  (NK_SMEM_BASE + 3 * NK_SMEM_TILE_SIZE + 0xa000)
#define SHARED_L  (NK_SMEM_BASE + 0xa400)
#define DONE      (NK_SMEM_BASE + 0xa800)
#define START     (NK_SMEM_BASE + HELPER * NK_SMEM_TILE_SIZE + 0xa800)
#define GO        0x5a17
#define TRIES     100

        .macro  FILL
        vsetvli t0, zero, e16, m8, tu, mu
        vid.v   v8
        vadd.vx v8, v8, s5
        vse16.v v8, (s0)
        .endm

/* Each case has its own words of the area; the atomic follows the vector
   access with no instruction between them. */

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        KEEP_INIT
        li      t0, HELPER
        beq     a0, t0, helper
        mv      s9, ra
        li      s5, 0x5300
        la      a5, indices

        .irp    area, LOCAL, REMOTE
        li      s0, \area
        FILL
        addi    s5, s5, 0x100

        /* ------------------------------------------------------------ vector store, then AMO */
        vsetivli zero, 4, e64, m1, tu, mu
        li      t1, 0x1000000000000001
        vmv.v.x v1, t1
        vse64.v v1, (s0)
        addi    a1, s0, 8
        li      t2, 5
        amoadd.d t0, t2, (a1)
        NK_EXPECT t0, 0x1000000000000001, 1

        addi    a1, s0, 19
        vsetivli zero, 3, e8, m1, tu, mu
        vmv.v.i v2, -6
        vse8.v  v2, (a1)
        addi    a1, s0, 16
        li      t2, 0x0f0
        amoor.w t0, t2, (a1)
        add     s4, s4, t0
        vse8.v  v2, (a1)
        addi    a1, s0, 20
        amoxor.w.aqrl t0, t2, (a1)
        add     s4, s4, t0

        addi    a1, s0, 32
        li      a2, 8
        vsetivli zero, 4, e32, m1, tu, mu
        vmv.v.i v3, 11
        vsse32.v v3, (a1), a2
        addi    a1, s0, 40
        amoswap.w t0, t2, (a1)
        NK_EXPECT t0, 11, 2
        vsse32.v v3, (a1), a2
        addi    a1, s0, 48
        li      t2, -1
        amomax.d t0, t2, (a1)
        add     s4, s4, t0

        addi    a1, s0, 64
        vsetivli zero, 3, e64, m1, tu, mu
        vle64.v v4, (a5)
        li      t1, 0x77
        vmv.v.x v5, t1
        vsuxei64.v v5, (a1), v4
        addi    a1, s0, 72
        li      t2, 0x100
        amominu.d t0, t2, (a1)
        NK_EXPECT t0, 0x77, 3

        /* masked off words keep the fill and are not accessed */
        li      t1, 5
        vsetivli zero, 1, e8, m1, tu, mu
        vmv.s.x v0, t1
        vsetivli zero, 4, e64, m1, tu, mu
        vmv.v.i v6, 3
        addi    a1, s0, 96
        vse64.v v6, (a1), v0.t
        addi    a1, s0, 104
        li      t2, 1
        amoadd.d t0, t2, (a1)
        add     s4, s4, t0
        vse64.v v6, (a1), v0.t
        addi    a1, s0, 112
        amoand.d.aq t0, t2, (a1)
        NK_EXPECT t0, 3, 4

        /* ------------------------------------------------------------ LR, vector store over the word, SC fails */
        addi    a1, s0, 128
        lr.d    t0, (a1)
        vsetivli zero, 1, e64, m1, tu, mu
        vse64.v v6, (a1)
        sc.d    t1, t2, (a1)
        NK_EXPECT t1, 1, 5
        lr.d    t0, (a1)
        sc.d    t1, t2, (a1)
        NK_EXPECT t1, 0, 6

        /* LR, vector store whose only zero-mask word is the reserved one, SC succeeds */
        addi    a1, s0, 136
        lr.d    t0, (a1)
        li      t1, 0xd
        vsetivli zero, 1, e8, m1, tu, mu
        vmv.s.x v0, t1
        vsetivli zero, 4, e64, m1, tu, mu
        addi    a2, s0, 128
        vse64.v v1, (a2), v0.t
        sc.d    t1, t2, (a1)
        NK_EXPECT t1, 0, 7

        /* LR of a word, vector store of its other half, SC fails */
        addi    a1, s0, 160
        lr.w    t0, (a1)
        addi    a2, s0, 164
        vsetivli zero, 1, e32, m1, tu, mu
        vse32.v v3, (a2)
        sc.w    t1, t2, (a1)
        NK_EXPECT t1, 1, 8

        /* LR, vector load of the word, SC succeeds */
        addi    a1, s0, 176
        lr.d    t0, (a1)
        vsetivli zero, 2, e64, m1, tu, mu
        vle64.v v7, (a1)
        sc.d    t1, t2, (a1)
        NK_EXPECT t1, 0, 9
        KEEP    v7

        /* LR, vector store of the next word in the block, SC succeeds */
        addi    a1, s0, 192
        lr.d    t0, (a1)
        addi    a2, s0, 200
        vsetivli zero, 8, e8, m1, tu, mu
        vse8.v  v2, (a2)
        sc.d    t1, t2, (a1)
        NK_EXPECT t1, 0, 10

        /* ------------------------------------------------------------ AMO or SC, then vector accesses */
        addi    a1, s0, 224
        li      t2, 0x40
        amoadd.d t0, t2, (a1)
        vsetivli zero, 2, e64, m1, tu, mu
        vle64.v v9, (a1)
        KEEP    v9
        addi    a1, s0, 240
        lr.d    t0, (a1)
        sc.d    t1, t2, (a1)
        vsetivli zero, 1, e64, m1, tu, mu
        vse64.v v1, (a1)
        ld      t3, 240(s0)
        NK_EXPECT t3, 0x1000000000000001, 11
        addi    a1, s0, 256
        amoswap.d t0, t2, (a1)
        vse64.v v6, (a1)
        amoadd.d t0, t2, (a1)
        NK_EXPECT t0, 3, 12
        .endr

        /* ------------------------------------------------------------ LR/SC beside the helper's vector stores */
        li      t0, SHARED_R
        sd      zero, 0(t0)
        li      t0, SHARED_L
        sd      zero, 0(t0)
        li      t0, DONE
        sd      zero, 0(t0)
        fence
        li      t0, START
        li      t1, GO
        sd      t1, 0(t0)
        li      s0, SHARED_R
        call    count
        li      s0, SHARED_L
        call    count
        li      t1, DONE
        li      t2, GO
1:      ld      t0, 0(t1)
        bne     t0, t2, 1b
        li      t0, SHARED_R
        ld      t1, 0(t0)
        NK_EXPECT t1, TRIES, 13
        li      t0, SHARED_L
        ld      t1, 0(t0)
        NK_EXPECT t1, TRIES, 14

        KEEP_CHECK
        mv      ra, s9
        li      a0, 0
        ret

/* TRIES increments of word 0 of the block at s0 with LR and SC */
count:
        li      t3, TRIES
2:      lr.d    t0, (s0)
        addi    t0, t0, 1
        sc.d    t1, t0, (s0)
        bnez    t1, 2b
        addi    t3, t3, -1
        bnez    t3, 2b
        ret

/* ==========================================================================
 * Helper hart: masked vector stores to the other words of both blocks
 * ========================================================================== */
helper:
        li      t0, START
        li      t2, GO
4:      ld      t1, 0(t0)
        bne     t1, t2, 4b
        li      t1, 0xfe
        vsetivli zero, 1, e8, m1, tu, mu
        vmv.s.x v0, t1
        li      s0, SHARED_R
        li      s1, SHARED_L
        li      s2, 3 * TRIES
        vsetivli zero, 8, e64, m1, tu, mu
        vid.v   v1
3:      vadd.vi v1, v1, 1
        vse64.v v1, (s0), v0.t
        vse64.v v1, (s1), v0.t
        addi    s2, s2, -1
        bnez    s2, 3b
        fence
        li      t1, DONE
        li      t0, GO
        sd      t0, 0(t1)
        li      a0, 0
        ret

        .data
        .balign 64
indices:
        .dword  16, 0, 8

        KEEP_AREA 2 * 2 * 64
