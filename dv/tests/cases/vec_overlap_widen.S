/* ==========================================================================
 * vec_overlap_widen.S : widening with a source in the top of vd
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* All registers are refilled before each case and kept after it. The
   destination group is then written at 2 x SEW and its upper half, the
   overlapping source, at SEW, so that one register holds both layouts.
   vwmacc and a .wv form with vs2 equal to vd are left out, because they
   read one register at two widths, which RVV 1.0 reserves. */

        .macro  SETUP sew, wsew, lmul, wlmul, vd, vhi, vs
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, x0, e\wsew, m\wlmul, tu, mu
        vadd.vi v\vd, v\vd, 5
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v\vhi, v\vhi, -3
        vadd.vi v\vs, v\vs, 7
        .endm

        .macro  WIDEN sew, wsew, lmul, wlmul, vd, vhi, vs, vl
        li      s2, \vl

        /* vs2 in the top of vd, tail undisturbed */
        SETUP   \sew, \wsew, \lmul, \wlmul, \vd, \vhi, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vwadd.vv v\vd, v\vhi, v\vs
        KEEP_ALL

        /* vs1 in the top of vd, mask undisturbed */
        SETUP   \sew, \wsew, \lmul, \wlmul, \vd, \vhi, \vs
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vwsubu.vv v\vd, v\vs, v\vhi, v0.t
        KEEP_ALL

        /* scalar operand, masked and short */
        SETUP   \sew, \wsew, \lmul, \wlmul, \vd, \vhi, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vwaddu.vx v\vd, v\vhi, s3, v0.t
        KEEP_ALL

        /* both sources in the top of vd, on the multiplier */
        SETUP   \sew, \wsew, \lmul, \wlmul, \vd, \vhi, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vwmul.vv v\vd, v\vhi, v\vhi
        KEEP_ALL

        /* scalar operand on the multiplier, masked and short */
        SETUP   \sew, \wsew, \lmul, \wlmul, \vd, \vhi, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vwmulsu.vx v\vd, v\vhi, s3, v0.t
        KEEP_ALL

        /* wide vs2 elsewhere, vs1 in the top of vd */
        SETUP   \sew, \wsew, \lmul, \wlmul, \vd, \vhi, \vs
        vsetvli t0, x0, e\wsew, m\wlmul, tu, mu
        vadd.vi v24, v24, 1
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vwsub.wv v\vd, v24, v\vhi
        KEEP_ALL
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT
        li      s3, 0x9b3c5d7e1f20a4c6

        /* ------------------------------------------------------------ LMUL 1 */
        WIDEN   8, 16, 1, 2, 2, 3, 6, 37
        WIDEN   16, 32, 1, 2, 2, 3, 6, 20
        WIDEN   32, 64, 1, 2, 2, 3, 6, 11

        /* ------------------------------------------------------------ LMUL 2 */
        WIDEN   8, 16, 2, 4, 4, 6, 12, 75
        WIDEN   16, 32, 2, 4, 4, 6, 12, 41
        WIDEN   32, 64, 2, 4, 4, 6, 12, 19

        /* ------------------------------------------------------------ LMUL 4 */
        WIDEN   8, 16, 4, 8, 8, 12, 16, 150
        WIDEN   16, 32, 4, 8, 8, 12, 16, 83
        WIDEN   32, 64, 4, 8, 8, 12, 16, 45

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 54 * 2048
