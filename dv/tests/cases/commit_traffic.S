/* ==========================================================================
 * commit_traffic.S : partition commits while four harts move data
 * ========================================================================== */
#include "nk_test.h"

/* tiles 2 and 3 start in partition 1, which opens every page */
        NK_CONFIG NK_CR_TILE_PART, 0x50
        NK_CONFIG NK_CR_PART_0 + 0x100, 0
        NK_CONFIG NK_CR_PART_0 + 0x104, 0xfffffff
        NK_CONFIG NK_CR_PART_0 + 0x108, 7
        NK_CONFIG NK_CR_COMMIT, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0xf

/* Commits under traffic. None of them changes what the harts may access:
   a weight, an extra read-only window, then tile 1 moving to partition 1
   and back. */
        NK_CONFIG_RUN 300, NK_CR_PART_0 + 0x180, 5
        NK_CONFIG_RUN 0, NK_CR_PART_0 + 0x110, 0x80000
        NK_CONFIG_RUN 0, NK_CR_PART_0 + 0x114, 0x80fff
        NK_CONFIG_RUN 0, NK_CR_PART_0 + 0x118, 1
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x3
        NK_CONFIG_RUN 400, NK_CR_TILE_PART, 0x54
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x3
        NK_CONFIG_RUN 400, NK_CR_TILE_PART, 0x50
        NK_CONFIG_RUN 0, NK_CR_COMMIT, 0x3

#define SYNC   (NK_SMEM_BASE + 0x7000)
#define READY  0x600df1a6c0ffee44
#define ROUNDS 24

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        mv      s11, a0
        li      s0, SYNC

        /* ------------------------------------------------------------ hart 0 clears the counter */
        li      t2, READY
        bnez    s11, 1f
        sd      zero, 8(s0)
        fence
        sd      t2, 0(s0)
        j       2f
1:      ld      t3, 0(s0)
        bne     t3, t2, 1b
2:

        /* ------------------------------------------------------------ destinations in other tiles */
        addi    t0, s11, 5
        andi    t0, t0, 15
        slli    t0, t0, 17
        li      s1, NK_SMEM_BASE + 0x8000
        add     s1, s1, t0
        slli    t0, s11, 10
        add     s1, s1, t0
        addi    t0, s11, 9
        andi    t0, t0, 15
        slli    t0, t0, 17
        li      s2, NK_SMEM_BASE + 0x9000
        add     s2, s2, t0
        slli    t0, s11, 10
        add     s2, s2, t0

        li      s3, ROUNDS
3:
        /* a long vector store, then eight posted scalar stores */
        li      t0, 64
        vsetvli zero, t0, e64, m8, tu, mu
        vid.v   v8
        vadd.vx v8, v8, s3
        vse64.v v8, (s1)
        li      t1, 8
        mv      t2, s2
4:      sd      s3, 0(t2)
        addi    t2, t2, 8
        addi    t1, t1, -1
        bnez    t1, 4b
        fence

        /* read back */
        ld      t3, 504(s1)
        addi    t4, s3, 63
        bne     t3, t4, fail
        ld      t3, 56(s2)
        bne     t3, s3, fail
        vle64.v v16, (s1)
        vmsne.vv v0, v16, v8
        vcpop.m t5, v0
        bnez    t5, fail
        addi    s3, s3, -1
        bnez    s3, 3b

        /* ------------------------------------------------------------ hart 0 waits for the others */
        li      t1, 1
        addi    t0, s0, 8
        amoadd.d zero, t1, (t0)
        bnez    s11, 6f
5:      ld      t3, 8(s0)
        li      t4, 4
        bne     t3, t4, 5b
        sd      zero, 0(s0)
6:      li      a0, 0
        ret
fail:
        li      a0, 1
        ret
