/* ==========================================================================
 * vec_overlap_linkend.S : overlaps whose vl skips the converted words
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* Each overlap runs with a vl that ends before the last group of the
   converted register, with vl 0 and with vstart equal to vl. A younger
   instruction then reads the overlapped register at its new width, and
   every register is kept. */

/* vl and vstart of the case; vsetvli clears vstart, so it is written last */
        .macro  SETVL sew, lmul, vl, vstart
        li      t0, \vl
        vsetvli zero, t0, e\sew, m\lmul, tu, mu
        .if     \vstart
        li      t0, \vstart
        csrw    vstart, t0
        .endif
        .endm

        .macro  SETUP
        RANDOM_VREGS
        RANDOM_MASK
        .endm

        /* ------------------------------------------------------------ ALU widening */
        .macro  WADD vl, vstart
        SETUP
        vsetvli t0, x0, e16, m1, tu, mu
        vadd.vi v3, v3, 1
        vadd.vi v6, v6, 2
        SETVL   16, 1, \vl, \vstart
        vwadd.vv v2, v3, v6
        vsetvli t0, x0, e32, m2, tu, mu
        vadd.vi v4, v2, 1
        KEEP_ALL
        .endm

        /* ------------------------------------------------------------ MAC widening */
        .macro  WMUL vl, vstart
        SETUP
        vsetvli t0, x0, e32, m4, tu, mu
        vadd.vi v12, v12, 1
        vadd.vi v20, v20, 3
        SETVL   32, 4, \vl, \vstart
        vwmul.vv v8, v12, v20
        vsetvli t0, x0, e64, m8, tu, mu
        vadd.vi v16, v8, 1
        KEEP_ALL
        .endm

        /* ------------------------------------------------------------ extension by 8 and by 4 */
        .macro  ZEXT8 vl, vstart
        SETUP
        vsetvli t0, x0, e8, m1, tu, mu
        vadd.vi v15, v15, 1
        SETVL   64, 8, \vl, \vstart
        vzext.vf8 v8, v15
        vsetvli t0, x0, e64, m8, tu, mu
        vadd.vi v16, v8, 1
        KEEP_ALL
        .endm

        .macro  SEXT4 vl, vstart
        SETUP
        vsetvli t0, x0, e16, m2, tu, mu
        vadd.vi v14, v14, -1
        SETVL   64, 8, \vl, \vstart
        vsext.vf4 v8, v14, v0.t
        vsetvli t0, x0, e64, m8, tu, mu
        vadd.vi v16, v8, 1
        KEEP_ALL
        .endm

        /* ------------------------------------------------------------ mask result onto its source */
        .macro  MSEQ vl, vstart
        SETUP
        vsetvli t0, x0, e8, m2, tu, mu
        vadd.vi v8, v8, 1
        vmv.v.v v12, v8
        vadd.vi v12, v12, 1, v0.t
        SETVL   8, 2, \vl, \vstart
        vmseq.vv v8, v8, v12
        vsetvli t0, x0, e8, m8, tu, mu
        vmnand.mm v1, v8, v8
        KEEP_ALL
        .endm

        /* ------------------------------------------------------------ narrowing onto its source */
        .macro  NSRL vl, vstart
        SETUP
        vsetvli t0, x0, e32, m4, tu, mu
        vadd.vi v4, v4, 1
        SETVL   16, 2, \vl, \vstart
        vnsrl.wi v4, v4, 0
        vsetvli t0, x0, e16, m2, tu, mu
        vadd.vi v12, v4, 1
        KEEP_ALL
        .endm

        /* ------------------------------------------------------------ widening sums inside vs2 */
        .macro  WRED_VD vl
        SETUP
        vsetvli t0, x0, e8, m2, tu, mu
        vadd.vi v8, v8, 1
        vsetvli t0, x0, e16, m1, tu, mu
        vadd.vi v16, v16, 1
        SETVL   8, 2, \vl, 0
        vwredsum.vs v9, v8, v16
        vsetvli t0, x0, e16, m1, tu, mu
        vadd.vi v10, v9, 1
        KEEP_ALL
        .endm

        .macro  WRED_VS1 vl
        SETUP
        vsetvli t0, x0, e8, m2, tu, mu
        vadd.vi v8, v8, 1
        SETVL   8, 2, \vl, 0
        vwredsumu.vs v10, v8, v9
        vsetvli t0, x0, e8, m2, tu, mu
        vadd.vi v12, v8, 1
        KEEP_ALL
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT

        WADD    20, 0
        WADD    0, 0
        WADD    20, 20
        WADD    31, 30

        WMUL    50, 0
        WMUL    0, 0
        WMUL    50, 50

        ZEXT8   60, 0
        ZEXT8   0, 0
        ZEXT8   60, 60
        ZEXT8   64, 63

        SEXT4   50, 0
        SEXT4   0, 0
        SEXT4   50, 50

        MSEQ    20, 0
        MSEQ    0, 0
        MSEQ    20, 20

        NSRL    10, 0
        NSRL    0, 0
        NSRL    10, 10

        WRED_VD 0
        WRED_VD 3
        WRED_VS1 0
        WRED_VS1 3

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 24 * 2048
