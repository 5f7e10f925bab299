/* ==========================================================================
 * vec_overlap_wredsum.S : widening sums with vd inside the vs2 group
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* All registers are refilled before each case and kept after it. vs2 is
   then written at SEW and vs1 at 2 x SEW. The sum lands in element 0 of a
   register of the vs2 group, whose other bytes must keep their SEW values. */

        .macro  SETUP sew, wsew, lmul, vs2, vs1
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v\vs2, v\vs2, 3
        vsetvli t0, x0, e\wsew, m1, tu, mu
        vadd.vi v\vs1, v\vs1, -5
        .endm

        .macro  WREDSUM sew, wsew, lmul, vs2, vlast, vs1, vl
        li      s2, \vl

        /* vd on the first register of vs2, tail undisturbed */
        SETUP   \sew, \wsew, \lmul, \vs2, \vs1
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vwredsum.vs v\vs2, v\vs2, v\vs1
        KEEP_ALL

        /* vd on the last register of vs2, masked */
        SETUP   \sew, \wsew, \lmul, \vs2, \vs1
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vwredsumu.vs v\vlast, v\vs2, v\vs1, v0.t
        KEEP_ALL

        /* vd on the first register of vs2, masked and short */
        SETUP   \sew, \wsew, \lmul, \vs2, \vs1
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vwredsumu.vs v\vs2, v\vs2, v\vs1, v0.t
        KEEP_ALL
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT

        /* ------------------------------------------------------------ SEW 8 */
        WREDSUM 8, 16, 1, 10, 10, 14, 37
        WREDSUM 8, 16, 2, 10, 11, 14, 50
        WREDSUM 8, 16, 4, 12, 15, 16, 150
        WREDSUM 8, 16, 8, 8, 15, 16, 300

        /* ------------------------------------------------------------ SEW 16 */
        WREDSUM 16, 32, 1, 10, 10, 14, 20
        WREDSUM 16, 32, 2, 10, 11, 14, 41
        WREDSUM 16, 32, 4, 12, 15, 16, 83
        WREDSUM 16, 32, 8, 8, 15, 16, 150

        /* ------------------------------------------------------------ SEW 32 */
        WREDSUM 32, 64, 1, 10, 10, 14, 11
        WREDSUM 32, 64, 2, 10, 11, 14, 19
        WREDSUM 32, 64, 4, 12, 15, 16, 45
        WREDSUM 32, 64, 8, 8, 15, 16, 83

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 36 * 2048
