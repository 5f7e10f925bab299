/* ==========================================================================
 * vec_overlap_ext.S : extensions with the source in the top of vd
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* All registers are refilled before each case and kept after it. The
   destination group is then written at SEW and the overlapping source at
   SEW / factor. */

        .macro  SETUP sew, lmul, ssew, slmul, vd, vs
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v\vd, v\vd, 5
        vsetvli t0, x0, e\ssew, m\slmul, tu, mu
        vadd.vi v\vs, v\vs, -3
        .endm

        .macro  EXTEND factor, sew, lmul, ssew, slmul, vd, vs, vl
        li      s2, \vl

        /* zero extension, tail undisturbed */
        SETUP   \sew, \lmul, \ssew, \slmul, \vd, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vzext.vf\factor v\vd, v\vs
        KEEP_ALL

        /* sign extension, mask undisturbed */
        SETUP   \sew, \lmul, \ssew, \slmul, \vd, \vs
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vsext.vf\factor v\vd, v\vs, v0.t
        KEEP_ALL

        /* sign extension, masked and short */
        SETUP   \sew, \lmul, \ssew, \slmul, \vd, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vsext.vf\factor v\vd, v\vs, v0.t
        KEEP_ALL
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT

        /* ------------------------------------------------------------ vf2 */
        EXTEND  2, 16, 2, 8, 1, 4, 5, 37
        EXTEND  2, 32, 2, 16, 1, 4, 5, 20
        EXTEND  2, 64, 2, 32, 1, 4, 5, 11
        EXTEND  2, 16, 4, 8, 2, 8, 10, 75
        EXTEND  2, 32, 4, 16, 2, 8, 10, 41
        EXTEND  2, 64, 4, 32, 2, 8, 10, 19
        EXTEND  2, 16, 8, 8, 4, 16, 20, 150
        EXTEND  2, 32, 8, 16, 4, 16, 20, 83
        EXTEND  2, 64, 8, 32, 4, 16, 20, 45

        /* ------------------------------------------------------------ vf4 */
        EXTEND  4, 32, 4, 8, 1, 8, 11, 41
        EXTEND  4, 64, 4, 16, 1, 8, 11, 19
        EXTEND  4, 32, 8, 8, 2, 16, 22, 83
        EXTEND  4, 64, 8, 16, 2, 16, 22, 45

        /* ------------------------------------------------------------ vf8 */
        EXTEND  8, 64, 8, 8, 1, 16, 23, 45

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 42 * 2048
