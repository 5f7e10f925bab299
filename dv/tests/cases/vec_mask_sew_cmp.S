/* ==========================================================================
 * vec_mask_sew_cmp.S : vec_mask_sew with its mask made by a compare
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)

        /* ------------------------------------------------------------ written at EEW 32 */
        vsetvli s3, x0, e32, m1, tu, mu
        PATTERN v4, 0x01010101, 0x10203040
        PATTERN v5, 0x00030005, 0x00700090

        /* ------------------------------------------------------------ masked e16 add, tail short */
        /* the mask is written as a mask, so no data to mask conversion is
           needed: element i is active when bit i mod 8 of 0x5a is set */
        vsetvli s3, x0, e8, m1, tu, mu
        vid.v   v1
        vand.vi v1, v1, 7
        li      t0, 0x5a
        vmv.v.x v2, t0
        vsrl.vv v2, v2, v1
        vand.vi v2, v2, 1
        vmsne.vi v0, v2, 0
        li      t0, 19
        vsetvli s3, t0, e16, m1, tu, mu
        vadd.vv v4, v4, v5, v0.t
        SHOW    v4

        /* ------------------------------------------------------------ e8 tail write over e16 data */
        li      t0, 7
        vsetvli s3, t0, e8, m1, tu, mu
        vadd.vi v4, v4, 1
        SHOW    v4

        /* ------------------------------------------------------------ e64 masked load into e8 data */
        la      a2, words
        li      t0, 5
        vsetvli s3, t0, e64, m1, tu, mu
        vle64.v v4, (a2), v0.t
        SHOW    v4

        /* ------------------------------------------------------------ widening into a group written at e8 */
        vsetvli s3, x0, e8, m2, tu, mu
        PATTERN v6, 0x3d, 0x11
        li      t0, 23
        vsetvli s3, t0, e16, m1, tu, mu
        vwadd.vx v6, v4, t0, v0.t
        SHOW    v6, 2

        /* ------------------------------------------------------------ store at a third width */
        li      t0, 24
        vsetvli s3, t0, e32, m2, tu, mu
        la      a3, result
        vse32.v v6, (a3)
        la      a0, result
        li      a1, 128
        call    show_bytes

        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        SHOW_SUPPORT

        .data
        .balign 64
words:  .dword  0x1111111111111111, 0x2222222222222222, 0x3333333333333333
        .dword  0x4444444444444444, 0x5555555555555555, 0x6666666666666666
        .balign 64
result: .zero   128
