/* ==========================================================================
 * vec_overlap_v0data.S : masked instructions that read v0 as data
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* All registers are refilled before each case and kept after it. The v0
   group and the other operands are then written at SEW, and the instruction
   takes v0 as its mask and as a data source. RVV 1.0 reserves an encoding
   that reads one register at two widths, the mask counting as one; the
   cluster executes it. */

        .macro  SETUP sew, lmul, va, vb, vd, vs
        RANDOM_VREGS
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v\va, v\va, 1
        vadd.vi v\vb, v\vb, -1
        vadd.vv v0, v\va, v\vb
        vadd.vi v\vd, v\vd, 3
        vadd.vi v\vs, v\vs, -2
        .endm

        .macro  V0DATA sew, lmul, va, vb, vd, vs, vl
        li      s2, \vl

        /* vs2 is v0, full length */
        SETUP   \sew, \lmul, \va, \vb, \vd, \vs
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vv v\vd, v0, v\vs, v0.t
        KEEP_ALL

        /* vs1 is v0, tail undisturbed */
        SETUP   \sew, \lmul, \va, \vb, \vd, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vsub.vv v\vd, v\vs, v0, v0.t
        KEEP_ALL

        /* merge with v0 as vs2 */
        SETUP   \sew, \lmul, \va, \vb, \vd, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vmerge.vvm v\vd, v0, v\vs, v0
        KEEP_ALL

        /* multiply-add on the MAC */
        SETUP   \sew, \lmul, \va, \vb, \vd, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vmacc.vv v\vd, v0, v\vs, v0.t
        KEEP_ALL

        /* reduction over the v0 group */
        SETUP   \sew, \lmul, \va, \vb, \vd, \vs
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vredsum.vs v\vd, v0, v\vs, v0.t
        KEEP_ALL
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT

        /* ------------------------------------------------------------ LMUL 1 */
        V0DATA  8, 1, 1, 2, 4, 6, 37
        V0DATA  16, 1, 1, 2, 4, 6, 20
        V0DATA  32, 1, 1, 2, 4, 6, 11
        V0DATA  64, 1, 1, 2, 4, 6, 5

        /* ------------------------------------------------------------ LMUL 2 */
        V0DATA  8, 2, 2, 4, 8, 12, 75
        V0DATA  16, 2, 2, 4, 8, 12, 41
        V0DATA  32, 2, 2, 4, 8, 12, 19
        V0DATA  64, 2, 2, 4, 8, 12, 11

        /* ------------------------------------------------------------ LMUL 4 */
        V0DATA  8, 4, 4, 8, 12, 16, 150
        V0DATA  16, 4, 4, 8, 12, 16, 83
        V0DATA  32, 4, 4, 8, 12, 16, 45
        V0DATA  64, 4, 4, 8, 12, 16, 19

        /* ------------------------------------------------------------ LMUL 8 */
        V0DATA  8, 8, 8, 16, 24, 16, 300
        V0DATA  16, 8, 8, 16, 24, 16, 150
        V0DATA  32, 8, 8, 16, 24, 16, 83
        V0DATA  64, 8, 8, 16, 24, 16, 45

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 80 * 2048
