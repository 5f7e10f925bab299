/* ==========================================================================
 * vec_chain_remote.S : chained vector kernels behind slow remote loads
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

#define REMOTE (NK_SMEM_BASE + 12 * NK_SMEM_TILE_SIZE + 0x4000)
#define LOCAL  (NK_SMEM_BASE + 0x4000)

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)

        /* ------------------------------------------------------------ samples in a far tile */
        li      s0, REMOTE
        li      t0, 0x0007fff38001000b
        li      t1, 0x0011001300170019
        li      t2, 128
        mv      t3, s0
1:      sd      t0, 0(t3)
        add     t0, t0, t1
        addi    t3, t3, 8
        addi    t2, t2, -1
        bnez    t2, 1b
        fence

        /* ------------------------------------------------------------ load, slide, reduce */
        li      t0, 128
        vsetvli s3, t0, e16, m4, tu, mu
        vmv.v.i v4, 0
        vle16.v v8, (s0)
        vslidedown.vi v16, v8, 1
        vslidedown.vi v20, v8, 17
        vredsum.vs v4, v16, v4
        vmv.x.s a2, v4
        SHOW    v16, 4
        SHOW    v20, 4

        /* ------------------------------------------------------------ four-tap widening MAC */
        vsetvli s3, t0, e32, m8, tu, mu
        vmv.v.i v24, 0
        vsetvli s3, t0, e16, m4, tu, mu
        li      s4, 0
        li      s5, 4
        li      s6, 3
2:      slli    t1, s4, 1
        add     t1, t1, s0
        vle16.v v8, (t1)
        vwmacc.vx v24, s6, v8
        addi    s6, s6, -7
        addi    s4, s4, 1
        bne     s4, s5, 2b
        SHOW    v24, 8

        /* ------------------------------------------------------------ widening reduction of the taps */
        vsetvli s3, t0, e16, m4, tu, mu
        vmv.v.i v4, 0
        vwredsum.vs v4, v8, v4
        vsetivli zero, 1, e32, m1, tu, mu
        vmv.x.s a3, v4

        /* ------------------------------------------------------------ results to local tile memory */
        li      s1, LOCAL
        li      t0, 128
        vsetvli s3, t0, e32, m8, tu, mu
        vse32.v v24, (s1)
        mv      a0, s1
        li      a1, 512
        call    show_bytes

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        SHOW_SUPPORT
