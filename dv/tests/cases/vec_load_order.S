/* ==========================================================================
 * vec_load_order.S : a scalar load never sees older data than a vector load
 * ========================================================================== */
#include "nk_test.h"

        NK_CONFIG NK_CR_BARRIER_MASK_0, 0x3
        NK_CONFIG NK_CR_FETCH_EN, 0x3

#define SHARED (NK_SMEM_BASE + 2 * NK_SMEM_TILE_SIZE + 0x800)
#define ROUNDS 60

        .macro  BARRIER
        fence
        sw      zero, 0(s1)
1:      wfi
        csrr    t0, mip
        and     t0, t0, s2
        beqz    t0, 1b
        csrc    mip, s2
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        li      s0, SHARED
        li      s1, NK_CTRL_BASE + NK_HR_ARRIVE_OFFSET
        li      s2, MIP_BARRIER
        csrs    mie, s2
        bnez    a0, 5f
        sd      zero, 0(s0)
        sd      zero, 8(s0)
5:      BARRIER
        bnez    a0, writer

        /* ------------------------------------------------------------ hart 0 reads vector first, then scalar */
        vsetivli zero, 2, e64, m1, tu, mu
        li      s3, ROUNDS
2:      vle64.v v1, (s0)
        ld      t1, 0(s0)
        vmv.x.s t2, v1
        bltu    t1, t2, fail
        addi    s3, s3, -1
        bnez    s3, 2b
        BARRIER
        li      a0, 0
        ret
fail:
        NK_FAIL 1

        /* ------------------------------------------------------------ hart 1 keeps counting up */
writer:
        li      t1, 0
        li      s3, 4 * ROUNDS
3:      addi    t1, t1, 1
        sd      t1, 0(s0)
        addi    s3, s3, -1
        bnez    s3, 3b
        BARRIER
        li      a0, 0
        ret
