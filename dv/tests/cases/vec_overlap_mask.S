/* ==========================================================================
 * vec_overlap_mask.S : mask results onto the low part of a source
 * ========================================================================== */
#include "nk_test.h"
#include "nk_vec_test.h"

/* All registers are refilled before each case and kept after it. The
   source groups are then written at SEW, and the second one equals the
   first in its lowest elements, so that the mask holds both values. */

        .macro  SETUP sew, lmul, va, vb, equal
        RANDOM_VREGS
        RANDOM_MASK
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vadd.vi v\va, v\va, 3
        vmv.v.v v\vb, v\va
        vadd.vi v\vb, v\vb, 1
        li      t0, \equal
        vsetvli zero, t0, e\sew, m\lmul, tu, mu
        vmv.v.v v\vb, v\va
        .endm

        .macro  COMPARE sew, lmul, va, vb, vl, equal
        li      s2, \vl

        /* vd on vs2, tail undisturbed */
        SETUP   \sew, \lmul, \va, \vb, \equal
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vmseq.vv v\va, v\va, v\vb
        KEEP_ALL

        /* vd on vs1, mask undisturbed */
        SETUP   \sew, \lmul, \va, \vb, \equal
        vsetvli t0, x0, e\sew, m\lmul, tu, mu
        vmsltu.vv v\va, v\vb, v\va, v0.t
        KEEP_ALL

        /* scalar operand, masked and short */
        SETUP   \sew, \lmul, \va, \vb, \equal
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vmsgt.vx v\va, v\va, s3, v0.t
        KEEP_ALL

        /* carry out with v0 as the carry in */
        SETUP   \sew, \lmul, \va, \vb, \equal
        vsetvli zero, s2, e\sew, m\lmul, tu, mu
        vmadc.vvm v\va, v\va, v\vb, v0
        KEEP_ALL
        .endm

        .text
        .globl  main
main:
        NK_VECTOR_INIT
        addi    sp, sp, -16
        sd      ra, 0(sp)
        KEEP_INIT
        li      s3, 0x0123456789abcdef

        /* ------------------------------------------------------------ SEW 8 */
        COMPARE 8, 1, 8, 12, 50, 30
        COMPARE 8, 2, 8, 12, 100, 60
        COMPARE 8, 4, 8, 12, 200, 120
        COMPARE 8, 8, 8, 16, 400, 240

        /* ------------------------------------------------------------ SEW 16 */
        COMPARE 16, 1, 8, 12, 25, 15
        COMPARE 16, 2, 8, 12, 50, 30
        COMPARE 16, 4, 8, 12, 100, 60
        COMPARE 16, 8, 8, 16, 200, 120

        /* ------------------------------------------------------------ SEW 32 */
        COMPARE 32, 1, 8, 12, 13, 8
        COMPARE 32, 2, 8, 12, 25, 15
        COMPARE 32, 4, 8, 12, 50, 30
        COMPARE 32, 8, 8, 16, 100, 60

        /* ------------------------------------------------------------ SEW 64 */
        COMPARE 64, 1, 8, 12, 6, 4
        COMPARE 64, 2, 8, 12, 13, 8
        COMPARE 64, 4, 8, 12, 25, 15
        COMPARE 64, 8, 8, 16, 50, 30

        KEEP_CHECK
        ld      ra, 0(sp)
        addi    sp, sp, 16
        li      a0, 0
        ret

        KEEP_AREA 64 * 2048
