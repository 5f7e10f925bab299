/* ==========================================================================
 * vec_chain_widen.S : widening MAC and reductions chained behind remote loads
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

#define REMOTE (NK_SMEM_BASE + 15 * NK_SMEM_TILE_SIZE + 0x2000)
#define LOCAL  (NK_SMEM_BASE + 0x6000)

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)

        /* ------------------------------------------------------------ samples in the farthest tile */
        li      s0, REMOTE
        li      t0, 0x7ff9000580030011
        li      t1, 0x0013fff700250007
        li      t2, 136
        mv      t3, s0
1:      sd      t0, 0(t3)
        add     t0, t0, t1
        addi    t3, t3, 8
        addi    t2, t2, -1
        bnez    t2, 1b
        fence

        /* ------------------------------------------------------------ four-tap widening MAC, each load chained */
        li      s2, 128
        vsetvli s3, s2, e32, m8, tu, mu
        vmv.v.i v24, 0
        vsetvli s3, s2, e16, m4, tu, mu
        li      s4, 0
        li      s5, 4
        li      s6, 5
2:      slli    t1, s4, 1
        add     t1, t1, s0
        vle16.v v8, (t1)
        vwmacc.vx v24, s6, v8
        addi    s6, s6, -9
        addi    s4, s4, 1
        bne     s4, s5, 2b
        SHOW    v24, 8

        /* ------------------------------------------------------------ reductions straight after a load */
        vsetvli s3, s2, e16, m4, tu, mu
        addi    t1, s0, 66
        vle16.v v12, (t1)
        vmv.v.i v4, 0
        vwredsum.vs v4, v12, v4
        vmv.s.x v5, zero
        vredmax.vs v5, v12, v5
        vsetivli zero, 1, e32, m1, tu, mu
        vmv.x.s a3, v4
        vsetivli zero, 1, e16, m1, tu, mu
        vmv.x.s a4, v5

        /* ------------------------------------------------------------ slide-down past the first group */
        vsetvli s3, s2, e16, m4, tu, mu
        addi    t1, s0, 130
        vle16.v v16, (t1)
        vslidedown.vi v20, v16, 19
        SHOW    v20, 4

        /* ------------------------------------------------------------ results to local tile memory */
        li      s1, LOCAL
        vsetvli s3, s2, e32, m8, tu, mu
        vse32.v v24, (s1)
        mv      a0, s1
        li      a1, 512
        call    show_bytes

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        SHOW_SUPPORT
