/* ==========================================================================
 * vec_overlap_narrow.S : narrowing onto the low part of its source
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* All registers are refilled before each case and kept after it. The
   source group is then written at 2 x SEW and vs1 at SEW. vxsat is read
   back after every clip. */

        .macro  SETUP sew, wsew, lmul, wlmul, vd, vs
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, x0, e\wsew, m\wlmul, tu, mu
        vadd.vi v\vd, v\vd, 5
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v\vs, v\vs, -1
        .endm

        .macro  NARROW sew, wsew, lmul, wlmul, vd, vs, vl
        li      s2, \vl

        /* logical shift, tail undisturbed */
        SETUP   \sew, \wsew, \lmul, \wlmul, \vd, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vnsrl.wi v\vd, v\vd, 3
        KEEP_ALL

        /* arithmetic shift by vs1, mask undisturbed */
        SETUP   \sew, \wsew, \lmul, \wlmul, \vd, \vs
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vnsra.wv v\vd, v\vd, v\vs, v0.t
        KEEP_ALL

        /* unsigned clip */
        SETUP   \sew, \wsew, \lmul, \wlmul, \vd, \vs
        csrwi   vxsat, 0
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vnclipu.wi v\vd, v\vd, 5
        csrr    s4, vxsat
        KEEP_ALL

        /* signed clip by a scalar, masked and short */
        SETUP   \sew, \wsew, \lmul, \wlmul, \vd, \vs
        csrwi   vxsat, 0
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vnclip.wx v\vd, v\vd, s3, v0.t
        csrr    s4, vxsat
        KEEP_ALL
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT
        li      s3, 7
        csrwi   vxrm, 2

        /* ------------------------------------------------------------ LMUL 1 */
        NARROW  8, 16, 1, 2, 4, 2, 37
        NARROW  16, 32, 1, 2, 4, 2, 20
        NARROW  32, 64, 1, 2, 4, 2, 11

        /* ------------------------------------------------------------ LMUL 2 */
        NARROW  8, 16, 2, 4, 4, 2, 75
        NARROW  16, 32, 2, 4, 4, 2, 41
        NARROW  32, 64, 2, 4, 4, 2, 19

        /* ------------------------------------------------------------ LMUL 4 */
        NARROW  8, 16, 4, 8, 8, 4, 150
        NARROW  16, 32, 4, 8, 8, 4, 83
        NARROW  32, 64, 4, 8, 8, 4, 45

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 36 * 2048
